// =============================================================================
// tb_buffer.sv: unit testbench of the cell buffer manager
// =============================================================================

module tb_buffer;

  import sl_pkg::*;
  import sl_buf_pkg::*;
  import tb_verdict_pkg::*;

  // ===========================================================================
  // Frame and cell list records
  // ===========================================================================

  class frame_c;
    int         id;
    int         port;
    int         cls;
    int         fnum;
    int         len;
    int         ncells;
    sl_rx_err_e err;
    int         stream;
    int         seq;
    bit         insert_tag;
    int         cells      [$];
    bit         mc;
    int         remaining;
    bit         abortable;
  endclass

  class cell_list_c;
    int cells[$];
  endclass

  typedef struct {
    int fid;
    int qid;
    int cls;
    longint not_before;
  } desc_t;

  typedef struct {
    int head;
    int ncells;
    bit mc;
    int fid;
  } free_req_t;

  localparam int EgDepth = TxCellFifoDepth;
  localparam byte OwnFree = 0;
  localparam byte OwnWriter = 1;
  localparam byte OwnFrame = 2;

  // ===========================================================================
  // Settings
  // ===========================================================================

  string                         test_name;
  int                            frames_per_port;
  int                            len_min;
  int                            len_max;
  int                            short_pct;
  int                            gap_min;
  int                            gap_max;
  bit                            line_rate;
  int                            mc_pct;
  int                            drop_pct;
  int                            err_pct;
  int                            drain_min;
  int                            drain_max;
  int                            start_delay_max;
  int                            setdec_pct;
  bit                            fixed_dest;
  bit                            all_dest;
  bit                            sync_start;
  int                            down_events;
  bit                            readers_paused;
  bit                            expect_overflow;
  bit                            forbid_overflow;
  bit                            express_only;
  bit                            alternate_class;
  int                            preempt_pct;
  bit                            hold_done;
  bit                            idle_unknown;
  int                            rounds;
  longint                        max_cycles;

  // ===========================================================================
  // Clock, reset and DUT
  // ===========================================================================

  logic                          clk;
  logic                          rst_n;
  logic           [NumPorts-1:0] port_up;
  logic           [NumPorts-1:0] cell_valid;
  sl_rx_cell_t                   rx_cell         [NumPorts];
  logic           [NumPorts-1:0] cell_ready;
  logic                          done_valid;
  sl_frame_done_t                done;
  logic                          done_ready;
  logic                          refset_valid;
  logic           [   CellW-1:0] refset_head;
  logic           [     PortW:0] refset_count;
  logic                          free_valid;
  sl_free_req_t                  free_req;
  logic                          free_ready;
  logic           [NumPorts-1:0] rd_start_valid;
  sl_rd_start_t                  rd_start        [NumPorts];
  logic           [  NumCtx-1:0] rd_idle;
  logic                          rd_done_valid;
  sl_rd_done_t                   rd_done;
  logic           [  NumCtx-1:0] eg_valid;
  sl_tx_cell_t                   eg_cell         [  NumCtx];
  logic           [  NumCtx-1:0] eg_ready;
  logic           [FifoCntW-1:0] eg_free         [  NumCtx];
  logic           [  NumCtx-1:0] eg_want;
  logic           [CellCntW-1:0] free_count;

  initial clk = 1'b0;
  always #1 clk = ~clk;

  sl_buffer dut (
      .clk_i           (clk),
      .rst_n_i         (rst_n),
      .port_up_i       (port_up),
      .cell_valid_i    (cell_valid),
      .cell_i          (rx_cell),
      .cell_ready_o    (cell_ready),
      .done_valid_o    (done_valid),
      .done_o          (done),
      .done_ready_i    (done_ready),
      .refset_valid_i  (refset_valid),
      .refset_head_i   (refset_head),
      .refset_count_i  (refset_count),
      .free_valid_i    (free_valid),
      .free_i          (free_req),
      .free_ready_o    (free_ready),
      .rd_start_valid_i(rd_start_valid),
      .rd_start_i      (rd_start),
      .rd_idle_o       (rd_idle),
      .rd_done_valid_o (rd_done_valid),
      .rd_done_o       (rd_done),
      .eg_valid_o      (eg_valid),
      .eg_cell_o       (eg_cell),
      .eg_ready_i      (eg_ready),
      .eg_free_i       (eg_free),
      .eg_want_i       (eg_want),
      .free_count_o    (free_count)
  );

  // ===========================================================================
  // Model state
  // ===========================================================================

  frame_c     frames         [int];
  int         next_fid;
  longint     cycle;
  int         errors;
  string      first_error;

  byte        owner          [NumCells];
  bit         rel_ok         [NumCells];
  int         cell_fid       [NumCells];
  int         free_cells;

  // writer side
  int         held           [  NumCtx];
  bit         abort_wait     [  NumCtx];
  longint     down_cycle     [  NumCtx];
  int         next_link      [  NumCtx];
  cell_list_c open_list      [  NumCtx];
  cell_list_c closed         [  NumCtx] [$];
  int         pend_done      [  NumCtx] [$];

  // ingress drivers
  int         in_fid         [NumPorts];
  int         in_idx         [NumPorts];
  int         in_left        [NumPorts];
  int         in_fnum        [NumPorts];
  int         in_cls         [NumPorts];
  int         in_susp_fid    [NumPorts];
  int         in_susp_idx    [NumPorts];
  bit         in_preempt     [NumPorts];
  bit         down_armed     [NumPorts];
  longint     in_next        [NumPorts];
  longint     in_sched       [NumPorts];
  int         in_stall       [NumPorts];
  int         max_stall;
  longint     max_lag;

  // queue manager and readers
  desc_t      dq             [  NumCtx] [$];
  free_req_t  fq             [       $];
  int         rd_fid         [  NumCtx];
  int         rd_pos         [  NumCtx];
  int         push_pos       [  NumCtx];
  bit         rd_down        [  NumCtx];
  bit         rd_busy        [  NumCtx];
  int         rd_qid         [  NumCtx];
  int         eg_count       [  NumCtx];
  longint     eg_next        [  NumCtx];
  longint     down_until     [NumPorts];
  int         refset_pend    [       $];

  // Never driven, so it stays unknown where the simulator has unknown values
  logic       unknown_probe;
  bit         four_state;

  // statistics
  longint     n_writes;
  longint     n_reads;
  longint     n_done;
  longint     n_overflow;
  longint     n_abort;
  longint     n_abandoned;
  longint     n_held_last;
  longint     n_held_unknown;
  longint     n_preempted;
  longint     n_mc;
  longint     n_setdec;
  longint     n_adjdec;
  longint     n_exhausted;
  longint     meas_start;
  longint     meas_writes;
  longint     meas_reads;
  bit         measuring;
  bit         prev_dec_valid;
  int         prev_dec_head;
  bit         traffic_on;
  int         trace_cell;

  // ===========================================================================
  // Helpers
  // ===========================================================================

  function automatic void fail(string msg);
    errors++;
    if (errors == 1) first_error = msg;
    $error("[%0d] %s", cycle, msg);
    if (errors >= 10) begin
      $display("TEST FAILED: %s", first_error);
      $fatal(1, "too many errors");
    end
  endfunction

  function automatic logic [7:0] byte_of(int fid, int offset);
    int unsigned h;
    h = fid * 32'h9E37_79B1 + offset * 32'h85EB_CA6B;
    h = h ^ (h >> 15);
    return h[7:0];
  endfunction

  function automatic logic [CellBits-1:0] cell_data(frame_c f, int idx);
    logic [CellBits-1:0] data;
    data = '0;
    for (int b = 0; b < CellBytes; b++) begin
      if (idx * CellBytes + b < f.len) data[8*b+:8] = byte_of(f.id, idx * CellBytes + b);
    end
    return data;
  endfunction

  function automatic int cell_bytes(frame_c f, int idx);
    int rest;
    rest = f.len - idx * CellBytes;
    return rest > CellBytes ? CellBytes : rest;
  endfunction

  function automatic int rand_range(int lo, int hi);
    if (hi <= lo) return lo;
    return lo + int'($urandom_range(hi - lo));
  endfunction

  function automatic bit chance(int pct);
    return int'($urandom_range(99)) < pct;
  endfunction

  function automatic void release_cells(frame_c f, int from);
    for (int i = from; i < f.cells.size(); i++) rel_ok[f.cells[i]] = 1'b1;
  endfunction

  function automatic void mc_decrement(frame_c f);
    if (f.remaining <= 0) begin
      fail($sformatf("frame %0d: decrement below zero", f.id));
      return;
    end
    f.remaining--;
    if (f.remaining == 0) release_cells(f, 0);
  endfunction

  // ===========================================================================
  // Cell ownership probes
  // ===========================================================================

  task automatic probe_returns();
    for (int l = 0; l < NumRetLanes; l++) begin
      if (dut.u_free_list.ret_valid_i[l]) begin
        int c;
        c = int'(dut.u_free_list.ret_cell_i[l]);
        // The unused cell of an aborted frame may come back before the
        // completion that reports the abort.
        for (int k = 0; k < NumCtx; k++) begin
          if (owner[c] == OwnWriter && held[k] == c && abort_wait[k]) begin
            rel_ok[c] = 1'b1;
            held[k]   = -1;
          end
        end
        if (owner[c] == OwnFree) begin
          fail($sformatf("cell %0d returned while free", c));
        end else if (!rel_ok[c]) begin
          fail($sformatf(
               "cell %0d returned before its owner released it (owner %0d, frame %0d)",
               c,
               owner[c],
               cell_fid[c]
               ));
        end
        if (c == trace_cell) $display("[%0d] trace: cell returned", cycle);
        owner[c]  = OwnFree;
        rel_ok[c] = 1'b0;
        free_cells++;
      end
    end
  endtask

  task automatic probe_alloc_write();
    int alloc_ctx;
    int alloc_c;
    alloc_ctx = -1;
    alloc_c   = -1;
    if (dut.u_free_list.alloc_take_i) begin
      alloc_c = int'(dut.u_free_list.alloc_cell_o);
      if (dut.u_writer.wr_any && dut.u_writer.wr_need_alloc) begin
        alloc_ctx = int'(dut.u_writer.wr_grant);
      end else begin
        alloc_ctx = int'(dut.u_writer.head_grant);
      end
      if (owner[alloc_c] != OwnFree) fail($sformatf("cell %0d allocated while owned", alloc_c));
      owner[alloc_c] = OwnWriter;
      if (alloc_c == trace_cell)
        $display("[%0d] trace: cell allocated to ctx %0d", cycle, alloc_ctx);
      free_cells--;
      if (free_cells == 0) n_exhausted++;
    end
    if (dut.u_writer.wr_req_o.valid) begin
      int k;
      int c;
      sl_link_t link;
      k    = int'(dut.u_writer.wr_grant);
      c    = int'(dut.u_writer.wr_req_o.index);
      link = dut.u_writer.wr_req_o.link;
      n_writes++;
      if (measuring) meas_writes++;
      if (held[k] != c) fail($sformatf("ctx %0d wrote cell %0d, holding %0d", k, c, held[k]));
      if (owner[c] != OwnWriter) fail($sformatf("cell %0d written while not allocated", c));
      if (next_link[k] >= 0 && next_link[k] != c) begin
        fail($sformatf("ctx %0d wrote cell %0d, link said %0d", k, c, next_link[k]));
      end
      open_list[k].cells.push_back(c);
      held[k] = -1;
      if (link.last) begin
        closed[k].push_back(open_list[k]);
        open_list[k] = new();
        next_link[k] = -1;
      end else begin
        if (alloc_ctx != k || int'(link.next) != alloc_c) begin
          fail($sformatf("ctx %0d link next %0d is not the cell allocated with it", k, link.next));
        end
        next_link[k] = int'(link.next);
      end
    end
    if (alloc_ctx >= 0) begin
      // the port state reaches the writer one cycle late
      if (cycle > down_cycle[alloc_ctx] + 2) abort_wait[alloc_ctx] = 1'b0;
      if (held[alloc_ctx] >= 0) fail($sformatf("ctx %0d allocated twice", alloc_ctx));
      held[alloc_ctx] = alloc_c;
      if (!(dut.u_writer.wr_any && dut.u_writer.wr_need_alloc)) next_link[alloc_ctx] = alloc_c;
    end
  endtask

  task automatic probe_reads();
    if (dut.u_banks.rd_valid_q) begin
      int k;
      int c;
      frame_c f;
      k = int'(dut.u_banks.rd_ctx_q);
      c = int'(dut.u_banks.rd_cell_q);
      n_reads++;
      if (measuring) meas_reads++;
      if (!rd_busy[k]) begin
        fail($sformatf("reader %0d read cell %0d while idle", k, c));
        return;
      end
      f = frames[rd_fid[k]];
      if (rd_pos[k] >= f.cells.size() || f.cells[rd_pos[k]] != c) begin
        fail($sformatf(
             "reader %0d read cell %0d at position %0d of frame %0d", k, c, rd_pos[k], f.id));
        return;
      end
      if (owner[c] != OwnFrame) fail($sformatf("reader %0d read cell %0d not in a frame", k, c));
      if (!f.mc) rel_ok[c] = 1'b1;
      rd_pos[k]++;
    end
  endtask

  task automatic probe_refcount();
    if (dut.u_refcount.s0_q.valid && !dut.u_refcount.s0_q.set) begin
      if (prev_dec_valid && prev_dec_head == int'(dut.u_refcount.s0_q.head)) n_adjdec++;
      prev_dec_valid = 1'b1;
      prev_dec_head  = int'(dut.u_refcount.s0_q.head);
    end else begin
      prev_dec_valid = 1'b0;
    end
    if (refset_valid && free_valid && free_ready && free_req.multicast &&
        free_req.head == refset_head) begin
      n_setdec++;
    end
  endtask

  // ===========================================================================
  // Completions and the queue manager
  // ===========================================================================

  function automatic int pick_dests(frame_c f, ref int dests[$]);
    int ups[$];
    dests.delete();
    for (int p = 0; p < NumPorts; p++) begin
      if (p != f.port && port_up[p] && down_until[p] == 0) ups.push_back(p);
    end
    if (ups.size() == 0) return 0;
    if (fixed_dest) begin
      dests.push_back((f.port + 1) % NumPorts);
      if (!port_up[dests[0]]) dests.delete();
      return dests.size();
    end
    if (all_dest || (chance(mc_pct) && ups.size() >= 2)) begin
      int n;
      ups.shuffle();
      n = all_dest ? ups.size() : rand_range(2, ups.size());
      for (int i = 0; i < n; i++) dests.push_back(ups[i]);
    end else begin
      dests.push_back(ups[$urandom_range(ups.size()-1)]);
    end
    return dests.size();
  endfunction

  task automatic enqueue(frame_c f, int p);
    desc_t d;
    int    k;
    d.fid = f.id;
    d.cls = sync_start ? 0 : int'($urandom_range(1));
    d.qid = d.cls * 4 + int'($urandom_range(3));
    d.not_before = cycle + rand_range(0, start_delay_max);
    k = 2 * p + d.cls;
    dq[k].push_back(d);
  endtask

  task automatic push_free(frame_c f, bit mc);
    free_req_t r;
    r.head   = f.cells.size() > 0 ? f.cells[0] : 0;
    r.ncells = f.cells.size();
    r.mc     = mc;
    r.fid    = f.id;
    fq.push_back(r);
  endtask

  task automatic handle_done();
    int         k;
    int         fid;
    frame_c     f;
    cell_list_c list;
    int         dests[$];
    sl_rx_err_e err;
    k   = 2 * int'(done.port) + int'(done.preemptable);
    err = done.fend.err;
    n_done++;
    if (pend_done[k].size() == 0) begin
      fail($sformatf("ctx %0d completed a frame that was not sent", k));
      return;
    end
    fid = pend_done[k].pop_front();
    f   = frames[fid];
    if (err == RxErrAbort) begin
      n_abort++;
      if (!f.abortable) fail($sformatf("frame %0d aborted without a port down", fid));
      if (int'(done.fend.frame_num) != f.fnum % 256) begin
        fail($sformatf(
             "ctx %0d abort of frame %0d numbered %0d, expected %0d",
             k,
             fid,
             done.fend.frame_num,
             f.fnum % 256
             ));
      end
      // every cell written before the end of a frame is full
      if (int'(done.fend.len) != int'(done.ncells) * CellBytes) begin
        fail(
            $sformatf(
            "ctx %0d abort of frame %0d: %0d bytes in %0d cells", k, fid, done.fend.len, done.ncells
            ));
      end
      // an overflowed frame has its list closed already
      if (closed[k].size() > 0) begin
        list = closed[k].pop_front();
        if (open_list[k].cells.size() != 0 || closed[k].size() != 0) begin
          fail($sformatf("ctx %0d aborted with cells of two frames", k));
        end
      end else begin
        list = open_list[k];
      end
      open_list[k] = new();
      next_link[k] = -1;
      if (held[k] >= 0) begin
        rel_ok[held[k]] = 1'b1;
        held[k] = -1;
      end
    end else begin
      if (int'(done.fend.frame_num) != f.fnum % 256 || int'(done.fend.len) != f.len) begin
        fail($sformatf(
             "ctx %0d completion frame %0d/%0d, expected %0d/%0d",
             k,
             done.fend.frame_num,
             done.fend.len,
             f.fnum % 256,
             f.len
             ));
      end
      if (err == RxErrOverflow) begin
        n_overflow++;
        if (f.err != RxErrNone) fail($sformatf("frame %0d: overflow replaced error", fid));
        if (forbid_overflow) fail($sformatf("frame %0d overflowed with room", fid));
      end else if (err != f.err) begin
        fail($sformatf("frame %0d: error %0d, expected %0d", fid, err, f.err));
      end
      list = new();
      if (done.ncells != 0) begin
        if (closed[k].size() == 0) begin
          fail($sformatf("ctx %0d completed %0d cells, none written", k, done.ncells));
        end else begin
          list = closed[k].pop_front();
        end
      end
      if (err == RxErrNone && int'(done.ncells) != f.ncells) begin
        fail($sformatf("frame %0d: %0d cells, expected %0d", fid, done.ncells, f.ncells));
      end
    end
    if (int'(done.ncells) != list.cells.size()) begin
      fail($sformatf(
           "ctx %0d completion of %0d cells, %0d written", k, done.ncells, list.cells.size()));
    end else if (done.ncells != 0 && int'(done.head) != list.cells[0]) begin
      fail($sformatf("ctx %0d completion head %0d, first cell %0d", k, done.head, list.cells[0]));
    end
    f.cells = list.cells;
    foreach (f.cells[i]) begin
      owner[f.cells[i]]    = OwnFrame;
      cell_fid[f.cells[i]] = fid;
    end

    // queue manager decision
    if (err != RxErrNone) begin
      if (f.cells.size() > 0) push_free(f, 1'b0);
      return;
    end
    if (pick_dests(f, dests) == 0 || (dests.size() == 1 && chance(drop_pct))) begin
      push_free(f, 1'b0);
      return;
    end
    if (dests.size() == 1) begin
      enqueue(f, dests[0]);
      return;
    end
    n_mc++;
    f.mc        = 1'b1;
    f.remaining = dests.size();
    refset_pend.push_back(fid);
    foreach (dests[i]) begin
      if ((i == 0 && chance(setdec_pct)) || chance(drop_pct)) begin
        push_free(f, 1'b1);
      end else begin
        enqueue(f, dests[i]);
      end
    end
  endtask

  // ===========================================================================
  // Readers and egress
  // ===========================================================================

  task automatic handle_rd_done();
    int     k;
    frame_c f;
    k = 2 * int'(rd_done.port) + int'(rd_done.queue_id[QueueW-1]);
    if (!rd_busy[k]) begin
      fail($sformatf("rd_done for idle reader %0d", k));
      return;
    end
    f = frames[rd_fid[k]];
    if (int'(rd_done.queue_id) != rd_qid[k] || int'(rd_done.len) != f.len ||
        int'(rd_done.ncells) != f.ncells) begin
      fail($sformatf(
           "reader %0d done: queue %0d len %0d cells %0d, expected %0d %0d %0d",
           k,
           rd_done.queue_id,
           rd_done.len,
           rd_done.ncells,
           rd_qid[k],
           f.len,
           f.ncells
           ));
    end
    if (rd_done.abandoned) begin
      n_abandoned++;
      if (!rd_down[k]) fail($sformatf("reader %0d abandoned with its port up", k));
      if (!f.mc) release_cells(f, rd_pos[k]);
    end else begin
      if (push_pos[k] != f.ncells) begin
        fail($sformatf("reader %0d done after %0d of %0d cells", k, push_pos[k], f.ncells));
      end
    end
    if (f.mc) mc_decrement(f);
    rd_busy[k] = 1'b0;
    rd_fid[k]  = -1;
  endtask

  task automatic check_push(int k);
    frame_c      f;
    sl_tx_cell_t c;
    int          idx;
    c = eg_cell[k];
    if (!rd_busy[k]) begin
      fail($sformatf("egress push on idle context %0d", k));
      return;
    end
    f   = frames[rd_fid[k]];
    idx = push_pos[k];
    if (idx >= f.ncells) begin
      fail($sformatf("context %0d pushed cell %0d of a %0d-cell frame", k, idx, f.ncells));
      return;
    end
    if (c.data != cell_data(f, idx))
      fail($sformatf("ctx %0d frame %0d cell %0d: data", k, f.id, idx));
    if (int'(c.nbytes) != cell_bytes(
            f, idx
        ) || c.first != (idx == 0) || c.last != (idx == f.ncells - 1) || c.aborted) begin
      fail($sformatf(
           "ctx %0d frame %0d cell %0d: nbytes %0d first %0d last %0d aborted %0d",
           k,
           f.id,
           idx,
           c.nbytes,
           c.first,
           c.last,
           c.aborted
           ));
    end
    if (idx == 0 && (c.meta.insert_tag != f.insert_tag || int'(c.meta.handle) != f.stream ||
                     int'(c.meta.seq) != f.seq || int'(c.meta.len) != f.len)) begin
      fail($sformatf("ctx %0d frame %0d: meta", k, f.id));
    end
    push_pos[k]++;
    eg_count[k]++;
    if (eg_count[k] > EgDepth) fail($sformatf("egress FIFO %0d overrun", k));
    if (!eg_ready[k]) fail($sformatf("egress push on context %0d without ready", k));
  endtask

  // ===========================================================================
  // Port down
  // ===========================================================================

  task automatic port_down(int p, int length);
    down_until[p] = cycle + length;
    if (trace_cell >= 0) $display("[%0d] trace: port %0d down", cycle, p);
    port_up[p] <= 1'b0;
    for (int cls = 0; cls < NumClasses; cls++) begin
      int k;
      k = 2 * p + cls;
      abort_wait[k] = 1'b1;
      down_cycle[k] = cycle;
      for (int i = 0; i < pend_done[k].size(); i++) frames[pend_done[k][i]].abortable = 1'b1;
      if (rd_busy[k]) rd_down[k] = 1'b1;
      eg_count[k] = 0;
      while (dq[k].size() > 0) begin
        desc_t d;
        d = dq[k].pop_front();
        push_free(frames[d.fid], frames[d.fid].mc);
      end
    end
    if (in_fid[p] >= 0) begin
      if (in_idx[p] == 0) in_left[p]++;
      in_fid[p] = -1;
    end
    in_susp_fid[p] = -1;
    in_preempt[p] = 1'b0;

    // the port reset restarts the frame numbers of the receive MAC
    in_fnum[p] = 0;
  endtask

  // ===========================================================================
  // Cycle loop
  // ===========================================================================

  always @(posedge clk) begin
    if (!rst_n) begin
      // a core reset alone leaves the ports up
      if (cycle == 0) port_up <= '0;
    end else begin
      cycle++;
      if (cycle == 1) port_up <= '1;

      // cell ownership
      probe_returns();
      probe_alloc_write();
      probe_reads();
      probe_refcount();

      // ingress handshakes
      for (int p = 0; p < NumPorts; p++) begin
        if (cell_valid[p] && port_up[p]) begin
          if (cell_ready[p]) begin
            frame_c f;
            f = frames[in_fid[p]];
            if (in_idx[p] == 0) pend_done[2*p+f.cls].push_back(f.id);
            in_idx[p]++;
            in_stall[p] = 0;
            if (line_rate) begin
              if (cycle - in_sched[p] > max_lag) max_lag = cycle - in_sched[p];
            end
            if (in_idx[p] == f.ncells) begin
              in_fid[p] = -1;
            end else if (f.cls == 1 && in_susp_fid[p] < 0 && in_left[p] > 0) begin
              // an express frame preempts the rest of this one
              if (preempt_pct > 0 && chance(preempt_pct)) begin
                in_susp_fid[p] = f.id;
                in_susp_idx[p] = in_idx[p];
                in_preempt[p]  = 1'b1;
                n_preempted++;
                in_fid[p] = -1;
              end
            end
          end else begin
            in_stall[p]++;
            if (in_stall[p] > max_stall) max_stall = in_stall[p];
          end
        end
      end

      // outputs of this cycle
      if (done_valid && done_ready) handle_done();
      if (rd_done_valid) handle_rd_done();
      for (int k = 0; k < NumCtx; k++) begin
        if (eg_valid[k]) begin
          if (port_up[k>>1]) check_push(k);
        end
      end
      if (free_valid && free_ready) begin
        free_req_t r;
        r = fq.pop_front();
        if (r.mc) mc_decrement(frames[r.fid]);
        else release_cells(frames[r.fid], 0);
      end

      // ports coming back
      for (int p = 0; p < NumPorts; p++) begin
        if (down_until[p] != 0 && cycle >= down_until[p]) begin
          down_until[p] = 0;
          port_up[p] <= 1'b1;
        end
      end
      if (traffic_on && down_events > 0 && chance(1) && $urandom_range(19) == 0) begin
        int p;
        p = int'($urandom_range(NumPorts - 1));
        if (port_up[p] && down_until[p] == 0) begin
          down_events--;
          port_down(p, rand_range(12, 80));
        end
      end

      // ports taken down in the middle of a frame
      for (int p = 0; p < NumPorts; p++) begin
        if (down_armed[p] && in_fid[p] >= 0 && in_idx[p] > 0) begin
          if (in_left[p] == 0 || chance(30)) begin
            down_armed[p] = 1'b0;
            port_down(p, rand_range(12, 40));
            in_left[p] = 0;
          end
        end
      end

      drive_ingress();
      drive_qm();
      drive_egress();
      if (cycle > max_cycles) begin
        $display("TEST FAILED: watchdog at cycle %0d", cycle);
        $fatal(1, "watchdog");
      end
    end
  end

  task automatic drive_ingress();
    for (int p = 0; p < NumPorts; p++) begin
      frame_c      f;
      sl_rx_cell_t c;
      if (in_fid[p] < 0 && in_susp_fid[p] >= 0 && !in_preempt[p]) begin
        in_fid[p]      = in_susp_fid[p];
        in_idx[p]      = in_susp_idx[p];
        in_susp_fid[p] = -1;
      end
      if (in_fid[p] < 0 && in_left[p] > 0 && port_up[p] && down_until[p] == 0) begin
        f = new();
        f.id = next_fid++;
        f.port = p;
        if (express_only || in_preempt[p]) f.cls = 0;
        else if (alternate_class) f.cls = 1 - in_cls[p];
        else f.cls = int'($urandom_range(1));
        in_cls[p]     = f.cls;
        in_preempt[p] = 1'b0;
        f.fnum        = in_fnum[p]++;
        if (chance(short_pct)) f.len = rand_range(1, 64);
        else f.len = rand_range(len_min, len_max);
        f.ncells = (f.len + CellBytes - 1) / CellBytes;
        f.err = chance(err_pct) ? RxErrCrc : RxErrNone;
        f.stream = int'($urandom_range(NumStreams - 1));
        f.seq = int'($urandom_range(16'hFFFF));
        f.insert_tag = 1'($urandom_range(1));
        frames[f.id] = f;
        in_fid[p] = f.id;
        in_idx[p] = 0;
        in_left[p]--;
      end
      cell_valid[p] <= 1'b0;
      if (idle_unknown && !(cell_valid[p] && !cell_ready[p])) rx_cell[p] <= 'x;
      if (in_fid[p] >= 0 && port_up[p] && down_until[p] == 0) begin
        f = frames[in_fid[p]];
        if (cell_valid[p] && !cell_ready[p]) begin
          cell_valid[p] <= 1'b1;
        end else if (cycle >= in_next[p]) begin
          c = '0;
          c.data = cell_data(f, in_idx[p]);
          c.nbytes = CellByteW'(cell_bytes(f, in_idx[p]));
          c.preemptable = 1'(f.cls);
          c.last = in_idx[p] == f.ncells - 1;
          if (c.last) begin
            c.fend.frame_num = FrameNumW'(f.fnum);
            c.fend.len = LenW'(f.len);
            c.fend.err = f.err;
          end
          rx_cell[p] <= c;
          cell_valid[p] <= 1'b1;
          if (line_rate) begin
            in_sched[p] = in_next[p];
            in_next[p]  = in_next[p] + ((in_fnum[p] + in_idx[p]) % 2 == 0 ? 9 : 10);
          end else begin
            in_next[p] = cycle + rand_range(gap_min, gap_max);
          end
        end
      end
    end
  endtask

  task automatic drive_qm();
    // completions
    done_ready   <= !hold_done && chance(90);

    // reference counts
    refset_valid <= 1'b0;
    if (refset_pend.size() > 0) begin
      frame_c f;
      f = frames[refset_pend.pop_front()];
      refset_valid <= 1'b1;
      refset_head  <= CellW'(f.cells[0]);
      refset_count <= (PortW + 1)'(f.remaining);
    end

    // frames given back
    if (!(free_valid && !free_ready)) begin
      free_valid <= 1'b0;
    end
    if (fq.size() > 0) begin
      free_valid <= 1'b1;
      free_req.head <= CellW'(fq[0].head);
      free_req.ncells <= FrameCellW'(fq[0].ncells);
      free_req.multicast <= fq[0].mc;
    end

    // reader starts
    rd_start_valid <= '0;
    if (sync_start) begin
      start_together();
    end else if (!readers_paused) begin
      for (int p = 0; p < NumPorts; p++) begin
        if (port_up[p] && down_until[p] == 0) begin
          for (int cls = 0; cls < NumClasses; cls++) begin
            int k;
            k = 2 * p + cls;
            if (dq[k].size() > 0 && !rd_busy[k] && rd_idle[k] && cycle >= dq[k][0].not_before) begin
              desc_t        d;
              sl_rd_start_t s;
              frame_c       f;
              d = dq[k].pop_front();
              f = frames[d.fid];
              s = '0;
              s.desc.head = CellW'(f.cells[0]);
              s.desc.len = LenW'(f.len);
              s.desc.multicast = f.mc;
              s.desc.is_stream = 1'b1;
              s.desc.stream = StreamW'(f.stream);
              s.desc.insert_tag = f.insert_tag;
              s.desc.seq = SeqW'(f.seq);
              s.desc.ingress_port = PortW'(f.port);
              s.queue_id = QueueW'(d.qid);
              s.preemptable = 1'(cls);
              rd_start[p] <= s;
              rd_start_valid[p] <= 1'b1;
              rd_busy[k]  = 1'b1;
              rd_fid[k]   = d.fid;
              rd_pos[k]   = 0;
              push_pos[k] = 0;
              rd_down[k]  = 1'b0;
              rd_qid[k]   = d.qid;
              break;
            end
          end
        end
      end
    end
  endtask

  // Every destination of the frame from port 0 starts in the same cycle, so
  // the readers finish it in adjacent cycles.
  task automatic start_together();
    int fid;
    fid = -1;
    for (int p = 1; p < NumPorts; p++) begin
      if (dq[2*p].size() == 0 || rd_busy[2*p] || !rd_idle[2*p] || !port_up[p]) return;
      if (fid >= 0 && dq[2*p][0].fid != fid) return;
      fid = dq[2*p][0].fid;
    end
    for (int p = 1; p < NumPorts; p++) begin
      desc_t        d;
      sl_rd_start_t st;
      frame_c       f;
      d = dq[2*p].pop_front();
      f = frames[d.fid];
      st = '0;
      st.desc.head = CellW'(f.cells[0]);
      st.desc.len = LenW'(f.len);
      st.desc.multicast = f.mc;
      st.desc.stream = StreamW'(f.stream);
      st.desc.insert_tag = f.insert_tag;
      st.desc.seq = SeqW'(f.seq);
      st.queue_id = QueueW'(d.qid);
      rd_start[p] <= st;
      rd_start_valid[p] <= 1'b1;
      rd_busy[2*p]  = 1'b1;
      rd_fid[2*p]   = d.fid;
      rd_pos[2*p]   = 0;
      push_pos[2*p] = 0;
      rd_down[2*p]  = 1'b0;
      rd_qid[2*p]   = d.qid;
    end
  endtask

  task automatic drive_egress();
    for (int k = 0; k < NumCtx; k++) begin
      if (!port_up[k>>1]) eg_count[k] = 0;
      if (eg_count[k] > 0 && cycle >= eg_next[k]) begin
        eg_count[k]--;
        if (line_rate) eg_next[k] = cycle + ((cycle % 2) == 0 ? 9 : 10);
        else eg_next[k] = cycle + rand_range(drain_min, drain_max);
      end
      eg_free[k]  <= FifoCntW'(EgDepth - eg_count[k]);
      eg_ready[k] <= port_up[k>>1] && !(down_until[k>>1] != 0);
    end

    // The classes that want each line change now and then, so the reader's
    // order of service moves between the two contexts of a port
    for (int k = 0; k < NumCtx; k++) begin
      if (chance(2)) eg_want[k] <= !eg_want[k];
    end
  endtask

  // ===========================================================================
  // Test control
  // ===========================================================================

  function automatic bit quiet();
    for (int p = 0; p < NumPorts; p++) begin
      if (in_left[p] > 0 || in_fid[p] >= 0 || in_susp_fid[p] >= 0 || down_until[p] != 0) begin
        return 1'b0;
      end
      if (down_armed[p]) return 1'b0;
    end
    for (int k = 0; k < NumCtx; k++) begin
      if (pend_done[k].size() > 0 || dq[k].size() > 0 || rd_busy[k]) return 1'b0;
    end
    return fq.size() == 0 && refset_pend.size() == 0;
  endfunction

  task automatic settle_cells();
    int settle;
    settle = 0;
    while (settle < 64) begin
      @(posedge clk);
      if (free_count == CellCntW'(NumCells) && free_cells == NumCells) settle++;
      else settle = 0;
      if (cycle > max_cycles) break;
    end
  endtask

  task automatic run_phase(int frames_each);
    for (int p = 0; p < NumPorts; p++) in_left[p] = (sync_start && p != 0) ? 0 : frames_each;
    traffic_on = 1'b1;
    while (!quiet()) @(posedge clk);
    traffic_on = 1'b0;
    settle_cells();
  endtask

  // Port 0 sends three frames that fill the completion path while it is
  // held, then frames A and B. The last cell of A cannot be written, so the
  // staging buffer holds it and the first cell of B when the port goes down.
  // A and B must each complete with an abort.
  task automatic abort_two();
    int     k;
    longint limit;
    k = 0;
    for (int r = 0; r < rounds; r++) begin
      longint aborts;
      aborts     = n_abort;
      hold_done  = 1'b1;
      in_left[0] = 5;
      traffic_on = 1'b1;
      limit      = cycle + 2000;
      while (!(pend_done[k].size() == 5 && dut.u_writer.skid_cnt_q[k] == 2) && cycle < limit) begin
        @(posedge clk);
      end
      if (cycle >= limit) begin
        fail($sformatf("round %0d: staging buffer never held two frames", r));
        break;
      end
      port_down(0, rand_range(12, 40));
      repeat (rand_range(0, 30)) @(posedge clk);
      hold_done = 1'b0;
      while (!quiet()) @(posedge clk);
      traffic_on = 1'b0;
      if (n_abort - aborts != 2) begin
        fail($sformatf("round %0d: %0d abort completions, expected 2", r, n_abort - aborts));
      end
      repeat (20) @(posedge clk);
    end
  endtask

  // Each round starts the frame numbers of the receive MACs at a random
  // offset, as after a core reset alone, and completes frames of alternating
  // classes with some preempted. Every port then goes down in the middle of a
  // frame, and each abort must carry the number that the MAC gave the frame.
  task automatic resync();
    for (int r = 0; r < rounds; r++) begin
      longint aborts;
      longint limit;

      // numbering ahead of the buffer
      for (int p = 0; p < NumPorts; p++) begin
        in_fnum[p] = rand_range(1, 255);
        in_left[p] = rand_range(3, 8);
      end
      traffic_on = 1'b1;
      while (!quiet()) @(posedge clk);

      // ports down with frames open
      aborts    = n_abort;
      hold_done = chance(50);
      limit     = cycle + 300;
      for (int p = 0; p < NumPorts; p++) begin
        in_left[p]    = rand_range(2, 6);
        down_armed[p] = 1'b1;
      end
      while (!quiet()) begin
        @(posedge clk);
        if (cycle > limit) hold_done = 1'b0;
      end
      hold_done  = 1'b0;
      traffic_on = 1'b0;
      settle_cells();
      if (n_abort - aborts < NumPorts) begin
        fail(
            $sformatf(
            "round %0d: %0d abort completions, expected at least %0d", r, n_abort - aborts, NumPorts
            ));
      end

      // core reset alone
      if (r < rounds - 1) begin
        rst_n <= 1'b0;
        repeat (4) @(posedge clk);
        rst_n <= 1'b1;
        for (int k = 0; k < NumCtx; k++) abort_wait[k] = 1'b0;
        repeat (4) @(posedge clk);
      end
    end
  endtask

  // Port 0 never sends, and every port drives an unknown cell while it offers
  // none, as a receive crossing does before its first cell. Completions are
  // held back in stretches, so the completion path fills while heads of
  // other contexts are last cells and port 0's contexts hold unknown flags.
  task automatic idle_hold();
    fork
      begin
        for (int p = 1; p < NumPorts; p++) in_left[p] = frames_per_port;
        traffic_on = 1'b1;
        while (!quiet()) @(posedge clk);
        traffic_on = 1'b0;
      end
      while (traffic_on || cycle < 100) begin
        hold_done = !hold_done;
        repeat (rand_range(hold_done ? 20 : 5, hold_done ? 200 : 60)) @(posedge clk);
      end
      while (traffic_on || cycle < 100) begin
        @(posedge clk);
        if (!dut.u_writer.can_complete_q) begin
          for (int k = 0; k < NumCtx; k++) begin
            if (dut.u_writer.has[k] && dut.u_writer.head_last_q[k] === 1'b1) n_held_last++;
          end
          if ($isunknown(dut.u_writer.head_last_q)) n_held_unknown++;
        end
      end
    join
    hold_done = 1'b0;
    settle_cells();
  endtask

  task automatic configure();
    frames_per_port = 60;
    len_min = 60;
    len_max = 1518;
    short_pct = 20;
    gap_min = 1;
    gap_max = 5 * NumPorts;
    line_rate = 1'b0;
    mc_pct = 25;
    drop_pct = 5;
    err_pct = 5;
    drain_min = 1;
    drain_max = 12;
    start_delay_max = 20;
    setdec_pct = 0;
    fixed_dest = 1'b0;
    all_dest = 1'b0;
    sync_start = 1'b0;
    down_events = 0;
    readers_paused = 1'b0;
    expect_overflow = 1'b0;
    forbid_overflow = 1'b1;
    express_only = 1'b0;
    alternate_class = 1'b0;
    preempt_pct = 0;
    hold_done = 1'b0;
    idle_unknown = 1'b0;
    rounds = 0;
    max_cycles = 400000;
    if (!$value$plusargs("test=%s", test_name)) test_name = "basic";
    case (test_name)
      "basic": ;
      "mcast": begin
        mc_pct = 70;
        drop_pct = 15;
        setdec_pct = 50;
        len_max = 400;
        gap_max = 10 * NumPorts;
      end
      "r1": begin
        all_dest = 1'b1;
        sync_start = 1'b1;
        len_min = 1;
        len_max = 32;
        short_pct = 0;
        gap_min = 1;
        gap_max = 3;
        drain_max = 2;
        start_delay_max = 0;
        err_pct = 0;
        drop_pct = 0;
        frames_per_port = 300;
      end
      "egress_down": begin
        mc_pct = 40;
        len_min = 500;
        drain_min = 4;
        drain_max = 20;
        down_events = 6;
        err_pct = 0;
      end
      "ingress_down": begin
        len_min = 800;
        gap_max = 3 * NumPorts;
        mc_pct = 0;
        down_events = 8;
        err_pct = 0;
      end
      "exhaust": begin
        frames_per_port = NumCells / (8 * NumPorts);
        len_min = 900;
        gap_max = 2;
        readers_paused = 1'b1;
        expect_overflow = 1'b1;
        forbid_overflow = 1'b0;
        mc_pct = 20;
      end
      "abort_two": begin
        express_only = 1'b1;
        len_min = 1;
        len_max = 3 * CellBytes;
        short_pct = 0;
        gap_min = 1;
        gap_max = 2;
        err_pct = 0;
        mc_pct = 0;
        drop_pct = 0;
        rounds = 40;
      end
      "resync": begin
        alternate_class = 1'b1;
        preempt_pct = 30;
        len_min = CellBytes + 1;
        len_max = 12 * CellBytes;
        short_pct = 0;
        rounds = 6;
      end
      "idle_hold": begin
        idle_unknown = 1'b1;
        frames_per_port = 40;
        mc_pct = 0;
      end
      "linerate": begin
        line_rate = 1'b1;
        fixed_dest = 1'b1;
        len_min = 69;
        len_max = 69;
        short_pct = 0;
        err_pct = 0;
        drop_pct = 0;
        mc_pct = 0;
        start_delay_max = 0;
        frames_per_port = 400;
      end
      default: begin
        $display("TEST FAILED: unknown test %s", test_name);
        $fatal(1, "unknown test");
      end
    endcase
  endtask

  initial begin
    int seed;
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    if (!$value$plusargs("trace_cell=%d", trace_cell)) trace_cell = -1;
    configure();
    cycle = 0;
    errors = 0;
    next_fid = 0;
    free_cells = NumCells;
    max_stall = 0;
    max_lag = 0;
    measuring = 1'b0;
    traffic_on = 1'b0;
    foreach (owner[c]) begin
      owner[c]  = OwnFree;
      rel_ok[c] = 1'b0;
    end
    for (int k = 0; k < NumCtx; k++) begin
      held[k] = -1;
      abort_wait[k] = 1'b0;
      down_cycle[k] = 0;
      next_link[k] = -1;
      open_list[k] = new();
      rd_fid[k] = -1;
      rd_busy[k] = 1'b0;
      eg_count[k] = 0;
      eg_next[k] = 0;
      eg_free[k] = FifoCntW'(EgDepth);
      rd_start[k>>1] = '0;
    end
    eg_want = '0;
    for (int p = 0; p < NumPorts; p++) begin
      in_fid[p] = -1;
      in_left[p] = 0;
      in_fnum[p] = 0;
      in_cls[p] = 1;
      in_susp_fid[p] = -1;
      in_susp_idx[p] = 0;
      in_preempt[p] = 1'b0;
      down_armed[p] = 1'b0;
      in_next[p] = 0;
      in_stall[p] = 0;
      down_until[p] = 0;
      rx_cell[p] = '0;
    end
    cell_valid = '0;
    done_ready = 1'b0;
    refset_valid = 1'b0;
    refset_head = '0;
    refset_count = '0;
    free_valid = 1'b0;
    free_req = '0;
    rd_start_valid = '0;
    eg_ready = '0;
    rst_n = 1'b0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (4) @(posedge clk);

    case (test_name)
      "exhaust": begin
        fork
          run_phase(frames_per_port);
          begin
            wait (n_overflow >= 4 || cycle > max_cycles / 2);
            repeat (200) @(posedge clk);
            readers_paused = 1'b0;
          end
        join
        forbid_overflow = 1'b1;
        gap_min = 2 * NumPorts;
        gap_max = 8 * NumPorts;
        mc_pct = 0;
        run_phase(frames_per_port / 2);
      end
      "linerate": begin
        fork
          run_phase(frames_per_port);
          begin
            repeat (2000) @(posedge clk);
            measuring  = 1'b1;
            meas_start = cycle;
            repeat (6000) @(posedge clk);
            measuring = 1'b0;
          end
        join
      end
      "abort_two": abort_two();
      "resync": resync();
      "idle_hold": idle_hold();
      default: run_phase(frames_per_port);
    endcase

    // final checks
    if (free_count != CellCntW'(NumCells)) begin
      fail($sformatf("free count %0d at the end, expected %0d", free_count, NumCells));
    end
    foreach (owner[c]) begin
      if (owner[c] != OwnFree) fail($sformatf("cell %0d still owned at the end", c));
    end
    if (free_cells != NumCells) fail($sformatf("model holds %0d free cells", free_cells));
    if (expect_overflow && (n_overflow == 0 || n_exhausted == 0)) begin
      fail("buffer never ran out of cells");
    end
    if (test_name == "mcast" && n_setdec == 0) fail("no set and decrement of one head in a cycle");
    if (test_name == "r1" && n_adjdec == 0) fail("no decrements of one head in adjacent cycles");
    if (test_name == "egress_down" && n_abandoned == 0) fail("no reader abandoned a frame");
    if (test_name == "ingress_down" && n_abort == 0) fail("no frame aborted at ingress");
    if (test_name == "abort_two" && n_abort != 2 * rounds)
      fail("not every round aborted two frames");
    if (test_name == "resync" && n_preempted == 0) fail("no frame was preempted");
    // A two-state simulator has no unknown flags to hold, which the log says
    four_state = $isunknown(unknown_probe);
    if (test_name == "idle_hold" && !four_state) begin
      $display("NOTE: unknown flags not required, the simulator has no unknown values");
    end
    if (test_name == "idle_hold" && (n_held_last == 0 || (four_state && n_held_unknown == 0))) begin
      fail($sformatf(
           "completions held with a last head cell in %0d cycles, with unknown flags in %0d",
           n_held_last,
           n_held_unknown
           ));
    end
    if (test_name == "linerate") begin
      real wr_rate;
      real rd_rate;
      wr_rate = real'(meas_writes) / 6000.0;
      rd_rate = real'(meas_reads) / 6000.0;
      $display("line rate: writes %0.3f and reads %0.3f cells per cycle, longest refusal %0d, ",
               wr_rate, rd_rate, max_stall, "largest lag %0d cycles", max_lag);
      if (wr_rate < 0.95 * 4.0 * NumPorts / 38.0) fail("write rate below line rate");
      if (max_stall > 16) fail("an ingress cell was refused for more than 16 cycles");
    end
    $display("frames %0d, writes %0d, reads %0d, multicast %0d, overflow %0d, abort %0d, ",
             next_fid, n_writes, n_reads, n_mc, n_overflow, n_abort,
             "abandoned %0d, set+dec %0d, adjacent dec %0d, cycles %0d", n_abandoned, n_setdec,
             n_adjdec, cycle);
    end_test(errors, first_error);
  end

endmodule
