// =============================================================================
// regs_top_port.svh: XGMII frame source and transmit frame counter
// =============================================================================

class regs_top_port;
  localparam int MinGap = 12;

  virtual sl_tb_xgmii_if vif;
  int                    port;

  // Receive line
  bytes_t                pending[$];
  bit [8:0]              lanes[$];
  int                    idle_lanes = MinGap;
  int unsigned           sent;

  // Transmit line
  bit                    in_frame;
  bytes_t                current;
  bytes_t                received[$];
  int unsigned           tx_frames;
  int unsigned           tx_bad;

  function new(int port, virtual sl_tb_xgmii_if vif);
    this.port = port;
    this.vif  = vif;
  endfunction

  function void send(bytes_t frame);
    pending.push_back(frame);
  endfunction

  function bit busy();
    return pending.size() != 0 || lanes.size() != 0;
  endfunction

  // Start, six preamble bytes, delimiter, frame and Terminate
  function void load(bytes_t frame);
    lanes.push_back({1'b1, XgmiiStart});
    repeat (6) lanes.push_back({1'b0, PreambleByte});
    lanes.push_back({1'b0, SfdExpress});
    foreach (frame[i]) lanes.push_back({1'b0, frame[i]});
    lanes.push_back({1'b1, XgmiiTerminate});
    sent++;
  endfunction

  function void drive();
    logic [XgmiiDataW-1:0] data;
    logic [ XgmiiCtlW-1:0] control;
    bit   [           8:0] code;

    for (int lane = 0; lane < XgmiiLanes; lane++) begin
      if (lanes.size() == 0 && lane == 0 && idle_lanes >= MinGap && pending.size() != 0)
        load(pending.pop_front());
      if (lanes.size() != 0) begin
        code       = lanes.pop_front();
        idle_lanes = 0;
      end else begin
        code = {1'b1, XgmiiIdle};
        idle_lanes++;
      end
      data[8*lane+:8] = code[7:0];
      control[lane]   = code[8];
    end
    vif.rxd <= data;
    vif.rxc <= control;
  endfunction

  // Frames seen on the transmit line, without preamble and delimiter
  function void monitor();
    for (int lane = 0; lane < XgmiiLanes; lane++) begin
      bit [7:0] data = vif.txd[8*lane+:8];
      bit       control = vif.txc[lane];
      if (!in_frame) begin
        if (control && data == XgmiiStart) begin
          in_frame = 1'b1;
          current.delete();
        end
      end else if (control) begin
        in_frame = 1'b0;
        if (data == XgmiiTerminate && current.size() > 7) begin
          current = current[7:$];
          tx_frames++;
          received.push_back(current);
          if (received.size() > 64) void'(received.pop_front());
        end else begin
          tx_bad++;
        end
      end else begin
        current.push_back(data);
      end
    end
  endfunction

  // The reset changes at an edge of the port clock
  task set_reset(bit held);
    @(posedge vif.clk);
    vif.rst_n = !held;
  endtask

  task run();
    vif.rxd = {XgmiiLanes{XgmiiIdle}};
    vif.rxc = '1;
    forever begin
      @(posedge vif.clk);
      monitor();
      drive();
    end
  endtask
endclass
