// =============================================================================
// sl_cls_regs.sv: classifier registers and forwarding entries
// =============================================================================

`include "sl_assert.svh"

module sl_cls_regs
  import sl_pkg::*;
  import sl_cls_pkg::*;
(
    input  logic                                          clk_i,
    input  logic                                          rst_n_i,
    input  sl_cfg_req_t                                   cfg_req_i,
    output sl_cfg_rsp_t                                   cfg_rsp_o,
    // per-port settings
    output logic           [  NumPorts-1:0][NumPorts-1:0] default_mask_o,
    output logic           [  NumPorts-1:0][ PcpMapW-1:0] pcp_map_o,
    // forwarding entries
    output logic           [NumStreams-1:0]               fwd_valid_o,
    output logic                                          fwd_we_o,
    output logic           [   StreamW-1:0]               fwd_waddr_o,
    output sl_cls_fwd_t                                   fwd_wdata_o,
    output logic                                          fwd_wvalid_o,
    // install engine
    output logic                                          cmd_valid_o,
    output sl_cls_cmd_e                                   cmd_o,
    output logic           [   StreamW-1:0]               cmd_stream_o,
    output sl_cls_key_t                                   cmd_key_o,
    input  logic                                          engine_busy_i,
    input  logic                                          status_valid_i,
    input  sl_cls_status_t                                status_i
);

  // ===========================================================================
  // Address map
  // ===========================================================================

  localparam logic [3:0] RegionPort = 4'h1;
  localparam logic [3:0] RegionStream = 4'h2;

  localparam logic [9:0] OffDefaultMask = 10'h000;
  localparam logic [9:0] OffPcpMap = 10'h004;

  localparam logic [5:0] OffKeyDaLo = 6'h00;
  localparam logic [5:0] OffKeyDaHi = 6'h04;
  localparam logic [5:0] OffKeyCtrl = 6'h08;
  localparam logic [5:0] OffKeyStatus = 6'h0C;
  localparam logic [5:0] OffFwdMask = 6'h10;
  localparam logic [5:0] OffFwdCtrl = 6'h14;

  localparam int unsigned PortIndexW = 6;
  localparam int unsigned StreamIndexW = 10;
  localparam int unsigned KeyHiW = 16;

  // FWD_CTRL fields
  localparam int unsigned CtrlSeqGen = 8;
  localparam int unsigned CtrlSeqRecover = 9;
  localparam int unsigned CtrlDropOnVerdict = 10;
  localparam int unsigned CtrlTagMask = 16;
  localparam int unsigned CtrlValid = 31;

  // KEY_DA_HI fields
  localparam int unsigned HiVid = 16;

  localparam logic [NumPorts-1:0] DefaultMaskReset = '1;
  localparam logic [PcpMapW-1:0] PcpMapReset = 24'hFA_C688;

  typedef enum logic [3:0] {
    AccError,
    AccDefaultMask,
    AccPcpMap,
    AccKeyDaLo,
    AccKeyDaHi,
    AccKeyCtrl,
    AccKeyStatus,
    AccFwdMask,
    AccFwdCtrl
  } access_e;

  // ===========================================================================
  // Request register
  // ===========================================================================

  // The request is registered before it is decoded, so that no path runs from
  // the bus into the stream tables
  sl_cfg_req_t req_q;
  sl_cfg_rsp_t rsp_q;

  sl_cfg_req u_req (
      .clk_i    (clk_i),
      .rst_n_i  (rst_n_i),
      .cfg_req_i(cfg_req_i),
      .done_i   (rsp_q.done),
      .req_o    (req_q)
  );

  // ===========================================================================
  // Decode
  // ===========================================================================

  logic    [             3:0] region;
  logic    [  PortIndexW-1:0] port_index;
  logic    [StreamIndexW-1:0] stream_index;
  logic    [       PortW-1:0] port_sel;
  logic    [     StreamW-1:0] stream_sel;
  access_e                    access;

  assign region       = req_q.addr[19:16];
  assign port_index   = req_q.addr[15:10];
  assign stream_index = req_q.addr[15:6];
  assign port_sel     = port_index[PortW-1:0];
  assign stream_sel   = stream_index[StreamW-1:0];

  always_comb begin
    access = AccError;
    if (region == RegionPort && port_index < PortIndexW'(NumPorts)) begin
      unique case (req_q.addr[9:0])
        OffDefaultMask: access = AccDefaultMask;
        OffPcpMap:      access = AccPcpMap;
        default:        access = AccError;
      endcase
    end else if (region == RegionStream && stream_index < StreamIndexW'(NumStreams)) begin
      unique case (req_q.addr[5:0])
        OffKeyDaLo:   access = AccKeyDaLo;
        OffKeyDaHi:   access = AccKeyDaHi;
        OffKeyCtrl:   access = AccKeyCtrl;
        OffKeyStatus: access = req_q.write ? AccError : AccKeyStatus;
        OffFwdMask:   access = AccFwdMask;
        OffFwdCtrl:   access = AccFwdCtrl;
        default:      access = AccError;
      endcase
    end
  end

  // ===========================================================================
  // Sequencing
  // ===========================================================================

  typedef enum logic [2:0] {
    StIdle,
    StRead,
    StKeyCmd,
    StStatus,
    StFwdCommit
  } state_e;

  state_e      state_q;
  state_e      state_d;
  sl_cfg_rsp_t rsp_d;
  logic        accept;
  logic        key_wait;

  // The request stays up in the cycle of done, so a new access starts only
  // once done has been seen. KEY_CTRL and KEY_STATUS wait for the engine.
  assign key_wait = engine_busy_i && (access == AccKeyCtrl || access == AccKeyStatus);
  assign accept   = req_q.valid && !rsp_q.done && (state_q == StIdle) && !key_wait;

  // ===========================================================================
  // Stream storage
  // ===========================================================================

  logic        [ NumStreams-1:0] key_lo_set_q;
  logic        [ NumStreams-1:0] key_hi_set_q;
  logic        [ NumStreams-1:0] key_ctrl_q;
  logic        [ NumStreams-1:0] fwd_mask_set_q;
  logic        [ NumStreams-1:0] fwd_set_q;
  logic        [ NumStreams-1:0] fwd_valid_q;

  logic                          key_lo_req;
  logic                          key_hi_req;
  logic                          stage_req;
  logic                          committed_req;
  logic                          committed_we;
  logic        [           31:0] key_lo_rdata;
  logic        [VidW+KeyHiW-1:0] key_hi_rdata;
  logic        [   NumPorts-1:0] stage_rdata;
  sl_cls_fwd_t                   committed_rdata;
  sl_cls_fwd_t                   commit_entry;

  logic                          write_lo;
  logic                          write_hi;
  logic                          write_stage;

  assign write_lo = accept && req_q.write && access == AccKeyDaLo;
  assign write_hi = accept && req_q.write && access == AccKeyDaHi;
  assign write_stage = accept && req_q.write && access == AccFwdMask;
  assign key_lo_req = accept && (access == AccKeyDaLo || (access == AccKeyCtrl && req_q.write));
  assign key_hi_req = accept && (access == AccKeyDaHi || (access == AccKeyCtrl && req_q.write));
  assign stage_req = write_stage || (accept && req_q.write && access == AccFwdCtrl);
  assign committed_req = (accept && !req_q.write && (access == AccFwdMask || access == AccFwdCtrl))
      || committed_we;
  assign committed_we = (state_q == StFwdCommit);

  sl_ram_1rw #(
      .Width(32),
      .Depth(NumStreams)
  ) u_key_lo (
      .clk_i  (clk_i),
      .req_i  (key_lo_req),
      .we_i   (write_lo),
      .addr_i (stream_sel),
      .wdata_i(req_q.wdata),
      .rdata_o(key_lo_rdata)
  );

  sl_ram_1rw #(
      .Width(VidW + KeyHiW),
      .Depth(NumStreams)
  ) u_key_hi (
      .clk_i  (clk_i),
      .req_i  (key_hi_req),
      .we_i   (write_hi),
      .addr_i (stream_sel),
      .wdata_i(req_q.wdata[HiVid+VidW-1:0]),
      .rdata_o(key_hi_rdata)
  );

  sl_ram_1rw #(
      .Width(NumPorts),
      .Depth(NumStreams)
  ) u_fwd_stage (
      .clk_i  (clk_i),
      .req_i  (stage_req),
      .we_i   (write_stage),
      .addr_i (stream_sel),
      .wdata_i(req_q.wdata[NumPorts-1:0]),
      .rdata_o(stage_rdata)
  );

  // Committed copy for register reads; the lanes have their own
  sl_ram_1rw #(
      .Width($bits(sl_cls_fwd_t)),
      .Depth(NumStreams)
  ) u_fwd_committed (
      .clk_i  (clk_i),
      .req_i  (committed_req),
      .we_i   (committed_we),
      .addr_i (stream_sel),
      .wdata_i(commit_entry),
      .rdata_o(committed_rdata)
  );

  // Staging words never written read as zero
  logic        [           31:0] key_lo_word;
  logic        [VidW+KeyHiW-1:0] key_hi_word;
  logic        [   NumPorts-1:0] stage_mask;
  sl_cls_fwd_t                   committed_entry;

  assign key_lo_word     = key_lo_set_q[stream_sel] ? key_lo_rdata : '0;
  assign key_hi_word     = key_hi_set_q[stream_sel] ? key_hi_rdata : '0;
  assign stage_mask      = fwd_mask_set_q[stream_sel] ? stage_rdata : '0;
  assign committed_entry = fwd_set_q[stream_sel] ? committed_rdata : '0;

  always_comb begin
    commit_entry                 = '0;
    commit_entry.mask            = stage_mask;
    commit_entry.tag_mask        = req_q.wdata[CtrlTagMask+:NumPorts];
    commit_entry.queue_id        = req_q.wdata[QueueW-1:0];
    commit_entry.seq_gen         = req_q.wdata[CtrlSeqGen];
    commit_entry.seq_recover     = req_q.wdata[CtrlSeqRecover];
    commit_entry.drop_on_verdict = req_q.wdata[CtrlDropOnVerdict];
  end

  // ===========================================================================
  // Register file
  // ===========================================================================

  logic [NumPorts-1:0][NumPorts-1:0] default_mask_q;
  logic [NumPorts-1:0][ PcpMapW-1:0] pcp_map_q;

  always_comb begin
    state_d = state_q;
    rsp_d   = '0;

    unique case (state_q)
      StIdle: begin
        if (accept) begin
          rsp_d.done = 1'b1;
          unique case (access)
            AccDefaultMask: rsp_d.rdata = 32'(default_mask_q[port_sel]);
            AccPcpMap:      rsp_d.rdata = 32'(pcp_map_q[port_sel]);
            AccKeyCtrl: begin
              if (req_q.write) begin
                rsp_d.done = 1'b0;
                state_d    = StKeyCmd;
              end else begin
                rsp_d.rdata = 32'(key_ctrl_q[stream_sel]);
              end
            end
            AccKeyStatus: begin
              rsp_d.done = 1'b0;
              state_d    = StStatus;
            end
            AccKeyDaLo, AccKeyDaHi, AccFwdMask: begin
              if (!req_q.write) begin
                rsp_d.done = 1'b0;
                state_d    = StRead;
              end
            end
            AccFwdCtrl: begin
              rsp_d.done = 1'b0;
              state_d    = req_q.write ? StFwdCommit : StRead;
            end
            default:        rsp_d.err = 1'b1;
          endcase
        end
      end

      StRead: begin
        rsp_d.done = 1'b1;
        unique case (access)
          AccKeyDaLo: rsp_d.rdata = key_lo_word;
          AccKeyDaHi: rsp_d.rdata = 32'(key_hi_word);
          AccFwdMask: rsp_d.rdata = 32'(committed_entry.mask);
          default: begin
            rsp_d.rdata[QueueW-1:0]            = committed_entry.queue_id;
            rsp_d.rdata[CtrlSeqGen]            = committed_entry.seq_gen;
            rsp_d.rdata[CtrlSeqRecover]        = committed_entry.seq_recover;
            rsp_d.rdata[CtrlDropOnVerdict]     = committed_entry.drop_on_verdict;
            rsp_d.rdata[CtrlTagMask+:NumPorts] = committed_entry.tag_mask;
            rsp_d.rdata[CtrlValid]             = fwd_valid_q[stream_sel];
          end
        endcase
        state_d = StIdle;
      end

      StKeyCmd: begin
        rsp_d.done = 1'b1;
        state_d    = StIdle;
      end

      StStatus: begin
        if (status_valid_i) begin
          rsp_d.done       = 1'b1;
          rsp_d.rdata[3:0] = status_i;
          state_d          = StIdle;
        end
      end

      StFwdCommit: begin
        rsp_d.done = 1'b1;
        state_d    = StIdle;
      end

      default: state_d = StIdle;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      state_q        <= StIdle;
      rsp_q          <= '0;
      default_mask_q <= {NumPorts{DefaultMaskReset}};
      pcp_map_q      <= {NumPorts{PcpMapReset}};
      key_lo_set_q   <= '0;
      key_hi_set_q   <= '0;
      key_ctrl_q     <= '0;
      fwd_mask_set_q <= '0;
      fwd_set_q      <= '0;
      fwd_valid_q    <= '0;
    end else begin
      state_q <= state_d;
      rsp_q   <= rsp_d;

      if (accept && req_q.write) begin
        unique case (access)
          AccDefaultMask: default_mask_q[port_sel] <= req_q.wdata[NumPorts-1:0];
          AccPcpMap:      pcp_map_q[port_sel] <= req_q.wdata[PcpMapW-1:0];
          AccKeyDaLo:     key_lo_set_q[stream_sel] <= 1'b1;
          AccKeyDaHi:     key_hi_set_q[stream_sel] <= 1'b1;
          AccKeyCtrl:     key_ctrl_q[stream_sel] <= req_q.wdata[0];
          AccFwdMask:     fwd_mask_set_q[stream_sel] <= 1'b1;
          default:        ;
        endcase
      end

      if (state_q == StFwdCommit) begin
        fwd_set_q[stream_sel]   <= 1'b1;
        fwd_valid_q[stream_sel] <= req_q.wdata[CtrlValid];
      end
    end
  end

  // ===========================================================================
  // Outputs
  // ===========================================================================

  assign cfg_rsp_o = rsp_q;
  assign default_mask_o = default_mask_q;
  assign pcp_map_o = pcp_map_q;

  assign fwd_valid_o = fwd_valid_q;
  assign fwd_we_o = (state_q == StFwdCommit);
  assign fwd_waddr_o = stream_sel;
  assign fwd_wdata_o = commit_entry;
  assign fwd_wvalid_o = req_q.wdata[CtrlValid];

  assign cmd_valid_o = (state_q == StKeyCmd) || accept && access == AccKeyStatus;
  assign cmd_o = (state_q == StKeyCmd) ? (req_q.wdata[0] ? CmdInstall : CmdRemove) : CmdStatus;
  assign cmd_stream_o = stream_sel;
  assign cmd_key_o = '{vid: key_hi_word[HiVid+:VidW], da: {key_hi_word[KeyHiW-1:0], key_lo_word}};

  // ===========================================================================
  // Assertions
  // ===========================================================================

  // An accepted request is still the one on the bus
  logic req_held;

  assign req_held = cfg_req_i.valid && (cfg_req_i.write == req_q.write) &&
      (cfg_req_i.addr == req_q.addr) && (cfg_req_i.wdata == req_q.wdata);

  `SL_ASSERT(a_done_pulse, rsp_q.done |=> !rsp_q.done, clk_i, rst_n_i)
  `SL_ASSERT_NEVER(a_accept_held, accept && !req_held, clk_i, rst_n_i)
  `SL_ASSERT(a_answer_bound, $rose(cfg_req_i.valid) |-> ##[1:CfgTimeoutCycles] rsp_q.done, clk_i,
             rst_n_i)
  `SL_ASSERT_NEVER(a_cmd_busy, cmd_valid_o && engine_busy_i, clk_i, rst_n_i)

endmodule
