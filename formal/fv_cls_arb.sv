// =============================================================================
// fv_cls_arb.sv: formal harness of the header arbitration
// =============================================================================

// Every port is up and no lane is stolen. Each lane's consumer releases a
// result in the cycle after its grant, so no lane runs out of credit. A header
// that is offered stays offered until it is taken.
module fv_cls_arb
  import sl_pkg::*;
  import sl_cls_pkg::*;
(
    input logic                       clk_i,
    input logic                       release_i,
    input logic        [NumPorts-1:0] hdr_valid_i,
    input sl_hdr_rec_t                hdr_i      [NumPorts]
);

  // Cycles an offered header may wait, two lanes serving the other ports
  localparam int unsigned WaitLimit = NumPorts - 2;

  logic                       rst_n_q = 1'b0;
  logic        [NumPorts-1:0] hdr_ready;
  logic        [NumLanes-1:0] lane_valid;
  sl_hdr_rec_t                lane_hdr       [NumLanes];
  logic        [   PortW-1:0] lane_port      [NumLanes];
  logic        [NumPorts-1:0] held_q = '0;

  always_ff @(posedge clk_i) begin
    if (release_i) begin
      rst_n_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    held_q <= hdr_valid_i & ~hdr_ready;
  end

  always_comb begin
    assume ((held_q & ~hdr_valid_i) == '0);
    if (!rst_n_q) begin
      assume (hdr_valid_i == '0);
    end
  end

  sl_cls_arb u_arb (
      .clk_i         (clk_i),
      .rst_n_i       (rst_n_q),
      .port_up_i     ('1),
      .hdr_valid_i   (hdr_valid_i),
      .hdr_i         (hdr_i),
      .hdr_ready_o   (hdr_ready),
      .steal_i       ('0),
      .release_i     (lane_valid),
      .release_port_i(lane_port),
      .lane_valid_o  (lane_valid),
      .lane_hdr_o    (lane_hdr),
      .lane_port_o   (lane_port)
  );

  // Every offered header counts, so the bound holds for the port's whole wait
  tb_cls_arb_wait #(
      .NumPorts (NumPorts),
      .WaitLimit(WaitLimit)
  ) u_wait (
      .clk_i    (clk_i),
      .rst_n_i  (rst_n_q),
      .offered_i(hdr_valid_i),
      .open_i   ('1),
      .taken_i  (hdr_ready)
  );

endmodule
