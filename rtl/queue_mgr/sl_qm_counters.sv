// =============================================================================
// sl_qm_counters.sv: frame counters, queue limits and register access
// =============================================================================

`include "sl_assert.svh"

module sl_qm_counters
  import sl_pkg::*;
(
    input  logic                       clk_i,
    input  logic                       rst_n_i,
    // enqueue events
    input  logic                       ev_valid_i,
    input  logic        [   PortW-1:0] ev_ingress_i,
    input  logic        [    LenW-1:0] ev_len_i,
    input  sl_drop_e                   ev_reason_i,
    input  logic        [  QueueW-1:0] ev_queue_i,
    input  logic        [NumPorts-1:0] ev_full_i,
    input  logic        [NumPorts-1:0] ev_down_i,
    // flushed descriptors and reader completions
    input  logic        [NumPorts-1:0] flush_valid_i,
    input  logic                       rd_done_valid_i,
    // Queue and cell count of a completion are taken by the rings
    /* verilator lint_off UNUSEDSIGNAL */
    input  sl_rd_done_t                rd_done_i,
    /* verilator lint_on UNUSEDSIGNAL */
    // frames sent and lost by the ports, and frames refused or lost at ingress
    input  logic        [ TxSentW-1:0] tx_frames_i    [NumPorts],
    input  logic        [      LenW:0] tx_bytes_i     [NumPorts],
    input  logic        [ TxLostW-1:0] tx_lost_i      [NumPorts],
    input  logic        [NumPorts-1:0] rx_refused_i,
    input  logic        [NumPorts-1:0] rx_lost_i,
    // queue state
    input  logic        [DescCntW-1:0] ring_count_i   [NumPorts][NumQueues],
    input  logic        [CellCntW-1:0] occupancy_i    [NumPorts][NumQueues],
    output logic        [CellCntW-1:0] limit_o        [NumPorts][NumQueues],
    // configuration bus
    input  sl_cfg_req_t                cfg_req_i,
    output sl_cfg_rsp_t                cfg_rsp_o
);

  localparam int unsigned CntW = 32;

  // ===========================================================================
  // Register map
  // ===========================================================================

  localparam logic [3:0] RegionPort = 4'h1;
  localparam logic [3:0] RegionCount = 4'h5;

  localparam logic [9:0] OffLimit = 10'h080;
  localparam logic [9:0] OffOccupancy = 10'h0C0;
  localparam logic [9:0] OffDepth = 10'h0E0;

  localparam logic [7:0] OffRxFrames = 8'h00;
  localparam logic [7:0] OffRxBytesLo = 8'h04;
  localparam logic [7:0] OffRxBytesHi = 8'h08;
  localparam logic [7:0] OffDropFrameErr = 8'h10;
  localparam logic [7:0] OffDropOverflow = 8'h14;
  localparam logic [7:0] OffDropNoDest = 8'h18;
  localparam logic [7:0] OffTxFrames = 8'h20;
  localparam logic [7:0] OffTxBytesLo = 8'h24;
  localparam logic [7:0] OffTxBytesHi = 8'h28;
  localparam logic [7:0] OffDropPortDown = 8'h30;

  typedef enum logic [3:0] {
    RegNone,
    RegLimit,
    RegOccupancy,
    RegDepth,
    RegRxFrames,
    RegRxBytesLo,
    RegRxBytesHi,
    RegDropFrameErr,
    RegDropOverflow,
    RegDropNoDest,
    RegTxFrames,
    RegTxBytesLo,
    RegTxBytesHi,
    RegDropPortDown,
    RegDropQueueFull
  } reg_e;

  // ===========================================================================
  // Event registers
  // ===========================================================================

  logic                    ev_valid_q;
  logic     [   PortW-1:0] ev_ingress_q;
  logic     [    LenW-1:0] ev_len_q;
  sl_drop_e                ev_reason_q;
  logic     [  QueueW-1:0] ev_queue_q;
  logic     [NumPorts-1:0] ev_full_q;
  logic     [NumPorts-1:0] ev_down_q;

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      ev_valid_q <= 1'b0;
      ev_full_q  <= '0;
      ev_down_q  <= '0;
    end else begin
      ev_valid_q <= ev_valid_i;
      ev_full_q  <= ev_full_i;
      ev_down_q  <= ev_down_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (ev_valid_i) begin
      ev_ingress_q <= ev_ingress_i;
      ev_len_q     <= ev_len_i;
      ev_reason_q  <= ev_reason_i;
      ev_queue_q   <= ev_queue_i;
    end
  end

  // ===========================================================================
  // Counters
  // ===========================================================================

  logic [CntW-1:0] rx_frames_q     [NumPorts];
  logic [CntW-1:0] rx_bytes_lo_q   [NumPorts];
  logic [CntW-1:0] rx_bytes_hi_q   [NumPorts];
  logic            rx_bytes_carry_q[NumPorts];
  logic [CntW-1:0] drop_err_q      [NumPorts];
  logic [CntW-1:0] drop_ovf_q      [NumPorts];
  logic [CntW-1:0] drop_nodest_q   [NumPorts];
  logic [CntW-1:0] tx_frames_q     [NumPorts];
  logic [CntW-1:0] tx_bytes_lo_q   [NumPorts];
  logic [CntW-1:0] tx_bytes_hi_q   [NumPorts];
  logic            tx_bytes_carry_q[NumPorts];
  logic [CntW-1:0] drop_down_q     [NumPorts];
  logic [CntW-1:0] drop_full_q     [NumPorts] [NumQueues];

  // 64-bit counters add into the low word and carry into the high word one
  // cycle later, so the value is {high + carry, low} at every cycle.
  for (genvar p = 0; p < NumPorts; p++) begin : g_port
    logic               rx_here;
    logic               abandon_here;
    logic [     CntW:0] rx_sum;
    logic [     CntW:0] tx_sum;
    logic [        1:0] rx_adds;
    logic [        1:0] ovf_adds;
    logic [        1:0] err_adds;
    logic [TxLostW+1:0] down_adds;

    // A frame refused at ingress counts as received and as an overflow, and
    // one lost in the receive crossing as received and as a frame error. A
    // frame counts as sent when its port reports it on the line.
    assign rx_here = ev_valid_q && (ev_ingress_q == PortW'(p));
    assign abandon_here = rd_done_valid_i && rd_done_i.abandoned && (rd_done_i.port == PortW'(p));
    assign rx_sum = (CntW + 1)'(rx_bytes_lo_q[p]) + (CntW + 1)'(rx_here ? ev_len_q : '0);
    assign tx_sum = (CntW + 1)'(tx_bytes_lo_q[p]) + (CntW + 1)'(tx_bytes_i[p]);
    assign rx_adds = 2'(rx_here) + 2'(rx_refused_i[p]) + 2'(rx_lost_i[p]);
    assign ovf_adds = 2'(rx_here && (ev_reason_q == DropOverflow)) + 2'(rx_refused_i[p]);
    assign err_adds = 2'(rx_here && (ev_reason_q == DropFrameErr)) + 2'(rx_lost_i[p]);
    assign down_adds = (TxLostW + 2)'(ev_down_q[p]) + (TxLostW + 2)'(flush_valid_i[p]) +
        (TxLostW + 2)'(abandon_here) + (TxLostW + 2)'(tx_lost_i[p]);

    always_ff @(posedge clk_i or negedge rst_n_i) begin
      if (!rst_n_i) begin
        rx_frames_q[p]      <= '0;
        rx_bytes_lo_q[p]    <= '0;
        rx_bytes_hi_q[p]    <= '0;
        rx_bytes_carry_q[p] <= 1'b0;
        drop_err_q[p]       <= '0;
        drop_ovf_q[p]       <= '0;
        drop_nodest_q[p]    <= '0;
        tx_frames_q[p]      <= '0;
        tx_bytes_lo_q[p]    <= '0;
        tx_bytes_hi_q[p]    <= '0;
        tx_bytes_carry_q[p] <= 1'b0;
        drop_down_q[p]      <= '0;
      end else begin
        rx_frames_q[p]      <= rx_frames_q[p] + CntW'(rx_adds);
        rx_bytes_lo_q[p]    <= rx_sum[CntW-1:0];
        rx_bytes_carry_q[p] <= rx_sum[CntW];
        rx_bytes_hi_q[p]    <= rx_bytes_hi_q[p] + CntW'(rx_bytes_carry_q[p]);
        drop_err_q[p]       <= drop_err_q[p] + CntW'(err_adds);
        drop_ovf_q[p]       <= drop_ovf_q[p] + CntW'(ovf_adds);
        drop_nodest_q[p]    <= drop_nodest_q[p] + CntW'(rx_here && (ev_reason_q == DropNoDest));
        tx_frames_q[p]      <= tx_frames_q[p] + CntW'(tx_frames_i[p]);
        tx_bytes_lo_q[p]    <= tx_sum[CntW-1:0];
        tx_bytes_carry_q[p] <= tx_sum[CntW];
        tx_bytes_hi_q[p]    <= tx_bytes_hi_q[p] + CntW'(tx_bytes_carry_q[p]);
        drop_down_q[p]      <= drop_down_q[p] + CntW'(down_adds);
      end
    end

    for (genvar q = 0; q < NumQueues; q++) begin : g_queue
      always_ff @(posedge clk_i or negedge rst_n_i) begin
        if (!rst_n_i) begin
          drop_full_q[p][q] <= '0;
        end else if (ev_full_q[p] && (ev_queue_q == QueueW'(q))) begin
          drop_full_q[p][q] <= drop_full_q[p][q] + CntW'(1);
        end
      end
    end
  end

  // ===========================================================================
  // Access decode
  // ===========================================================================

  logic                busy_q;
  logic                answered_q;
  logic                accept;
  logic                dec_valid_q;
  reg_e                dec_reg_q;
  logic [   PortW-1:0] dec_port_q;
  logic [  QueueW-1:0] dec_queue_q;
  logic                dec_write_q;
  logic [CellCntW-1:0] dec_wdata_q;

  reg_e                dec_reg;
  logic [   PortW-1:0] dec_port;
  logic [  QueueW-1:0] dec_queue;
  logic [CfgAddrW-1:0] addr;

  assign accept = cfg_req_i.valid && !busy_q && !answered_q;
  assign addr   = cfg_req_i.addr;

  // Per-port block: 0x10000 + p * 0x400. Counters: 0x50000 + p * 0x100, and
  // queue counters at 0x58000 + p * 0x100 + q * 4.
  always_comb begin
    dec_reg   = RegNone;
    dec_queue = addr[2+:QueueW];
    dec_port  = '0;

    if (addr[1:0] == 2'b00 && addr[19:16] == RegionPort) begin
      dec_port = addr[10+:PortW];
      if (addr[15:10] < 6'(NumPorts)) begin
        unique case (addr[9:5])
          OffLimit[9:5]:     dec_reg = RegLimit;
          OffOccupancy[9:5]: dec_reg = RegOccupancy;
          OffDepth[9:5]:     dec_reg = RegDepth;
          default:           dec_reg = RegNone;
        endcase
      end
    end else if (addr[1:0] == 2'b00 && addr[19:16] == RegionCount) begin
      dec_port = addr[8+:PortW];
      if (addr[14:8] < 7'(NumPorts)) begin
        if (addr[15]) begin
          if (addr[7:5] == 3'b000) dec_reg = RegDropQueueFull;
        end else begin
          unique case (addr[7:0])
            OffRxFrames:     dec_reg = RegRxFrames;
            OffRxBytesLo:    dec_reg = RegRxBytesLo;
            OffRxBytesHi:    dec_reg = RegRxBytesHi;
            OffDropFrameErr: dec_reg = RegDropFrameErr;
            OffDropOverflow: dec_reg = RegDropOverflow;
            OffDropNoDest:   dec_reg = RegDropNoDest;
            OffTxFrames:     dec_reg = RegTxFrames;
            OffTxBytesLo:    dec_reg = RegTxBytesLo;
            OffTxBytesHi:    dec_reg = RegTxBytesHi;
            OffDropPortDown: dec_reg = RegDropPortDown;
            default:         dec_reg = RegNone;
          endcase
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      busy_q      <= 1'b0;
      answered_q  <= 1'b0;
      dec_valid_q <= 1'b0;
    end else begin
      dec_valid_q <= accept;
      if (accept) busy_q <= 1'b1;
      else if (cfg_rsp_o.done) busy_q <= 1'b0;
      if (cfg_rsp_o.done) answered_q <= 1'b1;
      else if (!cfg_req_i.valid) answered_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (accept) begin
      dec_reg_q   <= dec_reg;
      dec_port_q  <= dec_port;
      dec_queue_q <= dec_queue;
      dec_write_q <= cfg_req_i.write;
      dec_wdata_q <= cfg_req_i.wdata[CellCntW-1:0];
    end
  end

  // ===========================================================================
  // Read data, limits and response
  // ===========================================================================

  logic        [CellCntW-1:0] limit_q     [NumPorts] [NumQueues];
  logic        [    CntW-1:0] rx_latch_q  [NumPorts];
  logic        [    CntW-1:0] tx_latch_q  [NumPorts];
  logic        [        31:0] rdata;
  logic                       err;
  logic                       limit_write;
  sl_cfg_rsp_t                rsp_q;

  always_comb begin
    rdata = '0;
    err   = 1'b0;
    unique case (dec_reg_q)
      RegLimit:         rdata = 32'(limit_q[dec_port_q][dec_queue_q]);
      RegOccupancy:     rdata = 32'(occupancy_i[dec_port_q][dec_queue_q]);
      RegDepth:         rdata = 32'(ring_count_i[dec_port_q][dec_queue_q]);
      RegRxFrames:      rdata = rx_frames_q[dec_port_q];
      RegRxBytesLo:     rdata = rx_bytes_lo_q[dec_port_q];
      RegRxBytesHi:     rdata = rx_latch_q[dec_port_q];
      RegDropFrameErr:  rdata = drop_err_q[dec_port_q];
      RegDropOverflow:  rdata = drop_ovf_q[dec_port_q];
      RegDropNoDest:    rdata = drop_nodest_q[dec_port_q];
      RegTxFrames:      rdata = tx_frames_q[dec_port_q];
      RegTxBytesLo:     rdata = tx_bytes_lo_q[dec_port_q];
      RegTxBytesHi:     rdata = tx_latch_q[dec_port_q];
      RegDropPortDown:  rdata = drop_down_q[dec_port_q];
      RegDropQueueFull: rdata = drop_full_q[dec_port_q][dec_queue_q];
      default:          err = 1'b1;
    endcase

    // Only the queue limits take writes
    if (dec_write_q) begin
      rdata = '0;
      err   = dec_reg_q != RegLimit;
    end
  end

  assign limit_write = dec_valid_q && dec_write_q && (dec_reg_q == RegLimit);

  for (genvar p = 0; p < NumPorts; p++) begin : g_limit
    for (genvar q = 0; q < NumQueues; q++) begin : g_queue
      always_ff @(posedge clk_i or negedge rst_n_i) begin
        if (!rst_n_i) begin
          limit_q[p][q] <= CellCntW'(NumCells);
        end else if (limit_write && (dec_port_q == PortW'(p)) && (dec_queue_q == QueueW'(q))) begin
          limit_q[p][q] <= dec_wdata_q;
        end
      end
    end

    always_ff @(posedge clk_i or negedge rst_n_i) begin
      if (!rst_n_i) begin
        rx_latch_q[p] <= '0;
        tx_latch_q[p] <= '0;
      end else if (dec_valid_q && !dec_write_q && (dec_port_q == PortW'(p))) begin
        if (dec_reg_q == RegRxBytesLo) begin
          rx_latch_q[p] <= rx_bytes_hi_q[p] + CntW'(rx_bytes_carry_q[p]);
        end
        if (dec_reg_q == RegTxBytesLo) begin
          tx_latch_q[p] <= tx_bytes_hi_q[p] + CntW'(tx_bytes_carry_q[p]);
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      rsp_q <= '0;
    end else begin
      rsp_q.done  <= dec_valid_q;
      rsp_q.err   <= dec_valid_q && err;
      rsp_q.rdata <= dec_valid_q ? rdata : '0;
    end
  end

  assign cfg_rsp_o = rsp_q;
  assign limit_o   = limit_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `SL_ASSERT(a_done_pulse, cfg_rsp_o.done |=> !cfg_rsp_o.done, clk_i, rst_n_i)
  `SL_ASSERT(a_done_requested, cfg_rsp_o.done |-> cfg_req_i.valid, clk_i, rst_n_i)

endmodule
