// =============================================================================
// sl_classifier.sv: header classification and forwarding results
// =============================================================================

module sl_classifier
  import sl_pkg::*;
  import sl_cls_pkg::*;
(
    input  logic                          clk_i,
    input  logic                          rst_n_i,
    input  logic           [NumPorts-1:0] port_up_i,
    input  logic           [NumPorts-1:0] hdr_valid_i,
    input  sl_hdr_rec_t                   hdr_i        [NumPorts],
    output logic           [NumPorts-1:0] hdr_ready_o,
    output logic           [         1:0] res_valid_o,
    output sl_cls_out_t                   res_o        [       2],
    input  logic           [         1:0] res_ready_i,
    input  sl_cfg_req_t                   cfg_req_i,
    output sl_cfg_rsp_t                   cfg_rsp_o,
    output logic                          install_err_o,
    output logic           [         1:0] jq_valid_o,
    output sl_wd_judge_t                  jq_o         [       2],
    input  sl_wd_verdict_t                jv_i         [       2]
);

  // ===========================================================================
  // Interconnect
  // ===========================================================================

  logic           [  NumLanes-1:0]               lane_valid;
  sl_hdr_rec_t                                   lane_hdr         [NumLanes];
  logic           [     PortW-1:0]               lane_port        [NumLanes];
  logic           [  NumLanes-1:0]               lane_release;
  logic           [     PortW-1:0]               lane_release_port[NumLanes];
  logic           [  NumLanes-1:0]               lane_busy;
  logic           [  NumLanes-1:0]               steal;
  sl_cls_tbl_op_t                                table_op         [NumLanes];
  sl_cls_row_t                                   row_a            [NumLanes];
  sl_cls_row_t                                   row_b            [NumLanes];

  logic           [  NumPorts-1:0][NumPorts-1:0] default_mask;
  logic           [  NumPorts-1:0][ PcpMapW-1:0] pcp_map;
  logic           [   NumSets-1:0][ NumWays-1:0] valid_a;
  logic           [   NumSets-1:0][ NumWays-1:0] valid_b;
  logic           [    NumOvf-1:0]               ovf_valid;
  sl_cls_entry_t  [    NumOvf-1:0]               ovf_entry;

  logic           [NumStreams-1:0]               fwd_valid;
  logic                                          fwd_we;
  logic           [   StreamW-1:0]               fwd_waddr;
  sl_cls_fwd_t                                   fwd_wdata;
  logic                                          fwd_wvalid;

  logic                                          cmd_valid;
  sl_cls_cmd_e                                   cmd;
  logic           [   StreamW-1:0]               cmd_stream;
  sl_cls_key_t                                   cmd_key;
  logic                                          engine_busy;
  logic                                          status_valid;
  sl_cls_status_t                                status;

  // ===========================================================================
  // Header arbitration
  // ===========================================================================

  sl_cls_arb u_arb (
      .clk_i         (clk_i),
      .rst_n_i       (rst_n_i),
      .port_up_i     (port_up_i),
      .hdr_valid_i   (hdr_valid_i),
      .hdr_i         (hdr_i),
      .hdr_ready_o   (hdr_ready_o),
      .steal_i       (steal),
      .release_i     (lane_release),
      .release_port_i(lane_release_port),
      .lane_valid_o  (lane_valid),
      .lane_hdr_o    (lane_hdr),
      .lane_port_o   (lane_port)
  );

  // ===========================================================================
  // Lookup lanes
  // ===========================================================================

  for (genvar l = 0; l < NumLanes; l++) begin : g_lane
    sl_cls_lookup u_lookup (
        .clk_i         (clk_i),
        .rst_n_i       (rst_n_i),
        .port_up_i     (port_up_i),
        .in_valid_i    (lane_valid[l]),
        .in_hdr_i      (lane_hdr[l]),
        .in_port_i     (lane_port[l]),
        .default_mask_i(default_mask),
        .pcp_map_i     (pcp_map),
        .valid_a_i     (valid_a),
        .valid_b_i     (valid_b),
        .ovf_valid_i   (ovf_valid),
        .ovf_entry_i   (ovf_entry),
        .fwd_valid_i   (fwd_valid),
        .fwd_we_i      (fwd_we),
        .fwd_waddr_i   (fwd_waddr),
        .fwd_wdata_i   (fwd_wdata),
        .fwd_wvalid_i  (fwd_wvalid),
        .op_i          (table_op[l]),
        .busy_o        (lane_busy[l]),
        .row_a_o       (row_a[l]),
        .row_b_o       (row_b[l]),
        .res_valid_o   (res_valid_o[l]),
        .res_o         (res_o[l]),
        .res_ready_i   (res_ready_i[l]),
        .release_o     (lane_release[l]),
        .release_port_o(lane_release_port[l]),
        .jq_valid_o    (jq_valid_o[l]),
        .jq_o          (jq_o[l]),
        .jv_i          (jv_i[l])
    );
  end

  // ===========================================================================
  // Key install engine
  // ===========================================================================

  sl_cls_install u_install (
      .clk_i         (clk_i),
      .rst_n_i       (rst_n_i),
      .cmd_valid_i   (cmd_valid),
      .cmd_i         (cmd),
      .cmd_stream_i  (cmd_stream),
      .cmd_key_i     (cmd_key),
      .busy_o        (engine_busy),
      .status_valid_o(status_valid),
      .status_o      (status),
      .lane_busy_i   (lane_busy),
      .row_a_i       (row_a),
      .row_b_i       (row_b),
      .op_o          (table_op),
      .steal_o       (steal),
      .valid_a_o     (valid_a),
      .valid_b_o     (valid_b),
      .ovf_valid_o   (ovf_valid),
      .ovf_entry_o   (ovf_entry),
      .install_err_o (install_err_o)
  );

  // ===========================================================================
  // Registers
  // ===========================================================================

  sl_cls_regs u_regs (
      .clk_i         (clk_i),
      .rst_n_i       (rst_n_i),
      .cfg_req_i     (cfg_req_i),
      .cfg_rsp_o     (cfg_rsp_o),
      .default_mask_o(default_mask),
      .pcp_map_o     (pcp_map),
      .fwd_valid_o   (fwd_valid),
      .fwd_we_o      (fwd_we),
      .fwd_waddr_o   (fwd_waddr),
      .fwd_wdata_o   (fwd_wdata),
      .fwd_wvalid_o  (fwd_wvalid),
      .cmd_valid_o   (cmd_valid),
      .cmd_o         (cmd),
      .cmd_stream_o  (cmd_stream),
      .cmd_key_o     (cmd_key),
      .engine_busy_i (engine_busy),
      .status_valid_i(status_valid),
      .status_i      (status)
  );

endmodule
