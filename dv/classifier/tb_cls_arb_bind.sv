// =============================================================================
// tb_cls_arb_bind.sv: progress checker on the header arbitration
// =============================================================================

// The bound is checked in cycles that meet the proof's environment: both lanes
// open and nothing of the port pending on either lane
bind sl_cls_arb tb_cls_arb_wait #(
    .NumPorts (sl_pkg::NumPorts),
    .WaitLimit(sl_pkg::NumPorts - 2)
) u_wait (
    .clk_i    (clk_i),
    .rst_n_i  (rst_n_i),
    .offered_i(hdr_valid_i & port_up_i),
    .open_i   (eligible[0] & eligible[1] & {sl_pkg::NumPorts{&lane_open}}),
    .taken_i  (hdr_ready_o)
);
