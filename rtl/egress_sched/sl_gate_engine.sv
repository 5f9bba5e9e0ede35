// =============================================================================
// sl_gate_engine.sv: gate control lists and hold of one port
// =============================================================================

`include "sl_assert.svh"

module sl_gate_engine
  import sl_pkg::*;
  import sl_gate_pkg::*;
(
    input  logic                 clk_i,
    input  logic                 rst_n_i,
    input  logic [  TimeNsW-1:0] now_i,
    input  logic [   RemHiW-1:0] now_mid_i,
    input  logic [TimeNsW/2-1:0] upper_i,
    input  logic [TimeNsW/2-1:0] upper_inc_i,
    input  logic [TimeNsW/2-1:0] upper_dec_i,
    input  logic                 time_jump_i,
    input  logic                 enable_i,
    input  logic                 enable_keep_i,
    input  logic                 change_i,
    input  logic [  TimeNsW-1:0] admin_base_i,
    input  logic [   CycleW-1:0] admin_cycle_i,
    input  logic [ ListLenW-1:0] admin_len_i,
    input  logic [         31:0] hold_advance_i,
    input  logic [         31:0] latency_comp_i,
    input  logic                 acc_req_i,
    input  logic                 acc_write_i,
    input  logic                 acc_oper_i,
    input  logic [   EntryW-1:0] acc_entry_i,
    input  logic                 acc_gates_i,
    input  logic [         31:0] acc_wdata_i,
    output logic                 acc_data_o,
    output logic                 acc_done_o,
    output logic [         31:0] acc_rdata_o,
    input  logic [     LenW-1:0] head_len_i    [NumQueues],
    output logic [NumQueues-1:0] gates_o,
    output logic                 hold_o,
    output logic [NumQueues-1:0] fit_o,
    output logic                 active_o,
    output logic                 pending_o,
    output logic [   EntryW-1:0] index_o,
    output logic [  TimeNsW-1:0] oper_base_o,
    output logic [   CycleW-1:0] oper_cycle_o,
    output logic [ ListLenW-1:0] oper_len_o
);

  // ===========================================================================
  // Change sequence
  // ===========================================================================

  typedef enum logic [2:0] {
    PhIdle,
    PhCompute,
    PhArmed,
    PhWindow,
    PhCopy
  } phase_e;

  phase_e                 phase_q;
  logic                   restart_q;
  logic                   waiting_q;
  logic                   active_q;
  logic                   oper_half_q;
  logic   [  TimeNsW-1:0] oper_base_q;
  logic   [   CycleW-1:0] oper_cycle_q;
  logic   [ ListLenW-1:0] oper_len_q;
  logic   [NumQueues-1:0] open_all_q;
  logic                   open_all_valid_q;

  logic                   begin_change;
  logic                   begin_restart;
  logic                   start_done;
  logic   [  TimeNsW-1:0] start_time;
  logic                   cut;
  logic                   commit;
  logic                   commit_half;
  logic                   step;
  logic                   copy_done;
  logic                   jump_q;
  logic                   swap_near_q;

  assign begin_change = enable_i && (phase_q == PhIdle) && (change_i || waiting_q);
  assign begin_restart = enable_i && (phase_q == PhIdle) && !begin_change && active_q
                         && (step || jump_q);

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      phase_q          <= PhIdle;
      restart_q        <= 1'b0;
      waiting_q        <= 1'b0;
      active_q         <= 1'b0;
      oper_half_q      <= 1'b0;
      oper_base_q      <= '0;
      oper_cycle_q     <= '0;
      oper_len_q       <= '0;
      open_all_valid_q <= 1'b0;
    end else if (!enable_i) begin
      // A list copy in progress finishes, so the administrative list reads
      // back whole
      phase_q          <= (phase_q == PhCopy && !copy_done) ? PhCopy : PhIdle;
      restart_q        <= 1'b0;
      waiting_q        <= 1'b0;
      active_q         <= 1'b0;
      open_all_valid_q <= 1'b0;
    end else begin
      if (change_i && phase_q != PhIdle) begin
        waiting_q <= 1'b1;
      end

      unique case (phase_q)
        PhIdle: begin
          if (begin_change) begin
            phase_q   <= PhCompute;
            restart_q <= 1'b0;
            waiting_q <= 1'b0;
          end else if (begin_restart) begin
            phase_q   <= PhCompute;
            restart_q <= 1'b1;
          end
        end

        PhCompute: begin
          if (start_done) begin
            phase_q <= PhArmed;
          end
        end

        PhArmed: begin
          if (cut) begin
            phase_q <= PhWindow;
          end
        end

        PhWindow: begin
          if (commit && restart_q) begin
            phase_q   <= PhIdle;
            restart_q <= 1'b0;
          end else if (commit) begin
            phase_q          <= PhCopy;
            active_q         <= 1'b1;
            oper_half_q      <= commit_half;
            oper_base_q      <= admin_base_i;
            oper_cycle_q     <= admin_cycle_i;
            oper_len_q       <= admin_len_i;
            open_all_valid_q <= 1'b0;
          end
        end

        PhCopy: begin
          if (copy_done) begin
            phase_q          <= PhIdle;
            open_all_valid_q <= 1'b1;
          end
        end

        default: begin
          phase_q <= PhIdle;
        end
      endcase
    end
  end

  // The window's arithmetic holds only part of the change time, so the change
  // is armed once the time's upper half is within one step of now
  logic [TimeNsW/2-1:0] swap_upper;

  assign swap_upper = start_time[TimeNsW-1:TimeNsW/2];

  // A time jump too large for the window's arithmetic restarts the list as a
  // step would. It is kept until the restart or a change begins.
  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      swap_near_q <= 1'b0;
      jump_q      <= 1'b0;
    end else begin
      swap_near_q <= (swap_upper == upper_i) || (swap_upper == upper_inc_i)
                     || (swap_upper == upper_dec_i);
      if (!enable_i || !active_q || begin_change || begin_restart) begin
        jump_q <= 1'b0;
      end else if (time_jump_i) begin
        jump_q <= 1'b1;
      end
    end
  end

  // First cycle start of the new list, or of the same list after a step. The
  // base and cycle are first read two cycles after the start, so they are
  // chosen a cycle ahead and kept in flops, off the adders' paths. The result
  // stays in the unit until the next start, which comes only after the change
  // has been taken, so it serves as the change time.
  logic [TimeNsW-1:0] start_base_q;
  logic [ CycleW-1:0] start_cycle_q;

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      start_base_q  <= '0;
      start_cycle_q <= MinCycleNs;
    end else begin
      start_base_q  <= restart_q ? oper_base_q : admin_base_i;
      start_cycle_q <= restart_q ? oper_cycle_q : admin_cycle_i;
    end
  end

  sl_gate_start u_start (
      .clk_i  (clk_i),
      .rst_n_i(rst_n_i),
      .start_i(begin_change || begin_restart),
      .abort_i(!enable_i),
      .now_i  (now_i),
      .base_i (start_base_q),
      .cycle_i(start_cycle_q),
      .done_o (start_done),
      .time_o (start_time)
  );

  // ===========================================================================
  // List RAM
  // ===========================================================================

  // Two lists per port, selected by the top address bit. The operational
  // list is the half named by oper_half_q, and a change flips it.
  logic                       gen_rd_req;
  logic        [RamAddrW-1:0] gen_rd_addr;
  logic                       acc_rd_req;
  logic        [RamAddrW-1:0] acc_rd_addr;
  logic                       copy_rd_req;
  logic        [RamAddrW-1:0] copy_rd_addr;
  logic                       acc_rd_grant;
  logic                       copy_rd_grant;
  logic                       ram_re;
  logic        [RamAddrW-1:0] ram_raddr;
  gate_entry_t                ram_rdata;
  logic                       ram_we;
  logic        [RamAddrW-1:0] ram_waddr;
  gate_entry_t                ram_wdata;
  logic                       acc_we;
  logic        [RamAddrW-1:0] acc_waddr;
  gate_entry_t                acc_wentry;
  logic                       copy_we;
  logic        [RamAddrW-1:0] copy_waddr;

  // The walker first, then register accesses, then the list copy
  assign acc_rd_grant  = acc_rd_req && !gen_rd_req;
  assign copy_rd_grant = copy_rd_req && !gen_rd_req && !acc_rd_req;
  assign ram_re        = gen_rd_req || acc_rd_req || copy_rd_req;

  always_comb begin
    if (gen_rd_req) begin
      ram_raddr = gen_rd_addr;
    end else if (acc_rd_req) begin
      ram_raddr = acc_rd_addr;
    end else begin
      ram_raddr = copy_rd_addr;
    end
  end

  assign ram_we    = acc_we || copy_we;
  assign ram_waddr = acc_we ? acc_waddr : copy_waddr;
  assign ram_wdata = acc_we ? acc_wentry : ram_rdata;

  sl_ram_1r1w #(
      .Width(GateWordW),
      .Depth(RamDepth)
  ) u_lists (
      .clk_i  (clk_i),
      .we_i   (ram_we),
      .waddr_i(ram_waddr),
      .wdata_i(ram_wdata),
      .re_i   (ram_re),
      .raddr_i(ram_raddr),
      .rdata_o(ram_rdata)
  );

  // ===========================================================================
  // Register access to the lists
  // ===========================================================================

  typedef enum logic [1:0] {
    AccIdle,
    AccRead,
    AccData,
    AccDone
  } acc_state_e;

  acc_state_e acc_state_q;
  logic       acc_half;

  // While the new list is copied back, both halves will hold it, and the
  // operational half already does
  assign acc_half    = (acc_oper_i || (phase_q == PhCopy)) ? oper_half_q : !oper_half_q;

  assign acc_rd_req  = (acc_state_q == AccRead);
  assign acc_rd_addr = {acc_half, acc_entry_i};
  assign acc_we      = (acc_state_q == AccData) && acc_write_i;
  assign acc_waddr   = {!oper_half_q, acc_entry_i};

  always_comb begin
    acc_wentry = ram_rdata;
    if (acc_gates_i) begin
      acc_wentry.gates = acc_wdata_i[NumQueues-1:0];
      acc_wentry.hold  = acc_wdata_i[NumQueues];
    end else begin
      acc_wentry.interval = acc_wdata_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      acc_state_q <= AccIdle;
    end else begin
      unique case (acc_state_q)
        AccIdle: begin
          if (acc_req_i) begin
            acc_state_q <= AccRead;
          end
        end
        AccRead: begin
          if (acc_rd_grant) begin
            acc_state_q <= AccData;
          end
        end
        AccData: begin
          acc_state_q <= AccDone;
        end
        AccDone: begin
          acc_state_q <= AccIdle;
        end
        default: begin
          acc_state_q <= AccIdle;
        end
      endcase
    end
  end

  // The read data is valid in the data cycle, and the register block holds
  // a single copy that the ports share
  assign acc_data_o  = (acc_state_q == AccData);
  assign acc_done_o  = (acc_state_q == AccDone);
  assign acc_rdata_o = acc_gates_i ? 32'({ram_rdata.hold, ram_rdata.gates}) : ram_rdata.interval;

  // ===========================================================================
  // Copy of a new operational list into the other half
  // ===========================================================================

  // Once a new list is operational its entries are copied to the other half,
  // so that the administrative list reads back as written. The copy also
  // finds the queues open in every entry of the list.
  logic [  EntryW:0] copy_next_q;
  logic              copy_data_q;
  logic [EntryW-1:0] copy_entry_q;

  assign copy_rd_req  = (phase_q == PhCopy) && (copy_next_q != (EntryW + 1)'(MaxEntries));
  assign copy_rd_addr = {oper_half_q, copy_next_q[EntryW-1:0]};
  assign copy_we      = copy_data_q;
  assign copy_waddr   = {!oper_half_q, copy_entry_q};
  assign copy_done    = (phase_q == PhCopy) && !copy_rd_req && !copy_data_q;

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      copy_next_q  <= '0;
      copy_data_q  <= 1'b0;
      copy_entry_q <= '0;
      open_all_q   <= '0;
    end else begin
      copy_data_q <= copy_rd_grant;
      if (copy_rd_grant) begin
        copy_entry_q <= copy_next_q[EntryW-1:0];
        copy_next_q  <= copy_next_q + (EntryW + 1)'(1);
      end
      if (copy_data_q && ({1'b0, copy_entry_q} < oper_len_q)) begin
        open_all_q <= open_all_q & ram_rdata.gates;
      end
      if (phase_q != PhCopy) begin
        copy_next_q <= '0;
      end
      if (phase_q == PhWindow && !restart_q) begin
        open_all_q <= '1;
      end
    end
  end

  // ===========================================================================
  // Walker and window
  // ===========================================================================

  logic       space;
  logic       push_valid;
  gate_slot_t push;
  logic       restart_held;
  logic       jump_held;

  sl_gate_gen u_gen (
      .clk_i       (clk_i),
      .rst_n_i     (rst_n_i),
      .run_i       (enable_i),
      .load_i      (cut),
      .load_half_i (restart_q ? oper_half_q : !oper_half_q),
      .load_len_i  (restart_q ? oper_len_q : admin_len_i),
      .load_cycle_i(restart_q ? oper_cycle_q : admin_cycle_i),
      .load_start_i(start_time[EndW-1:0]),
      .space_i     (space),
      .rd_req_o    (gen_rd_req),
      .rd_addr_o   (gen_rd_addr),
      .rd_data_i   (ram_rdata),
      .push_valid_o(push_valid),
      .push_o      (push)
  );

  // The restart after a step holds the entry until the list is cut at the
  // restart time. A jump holds it from the cycle it is seen, unless a change
  // is under way, which must still reach its commit.
  assign restart_held = restart_q && (phase_q == PhCompute || phase_q == PhArmed);
  assign jump_held    = jump_q && (phase_q == PhIdle || phase_q == PhCopy);

  sl_gate_window u_window (
      .clk_i         (clk_i),
      .rst_n_i       (rst_n_i),
      .run_i         (enable_i),
      .enable_keep_i (enable_keep_i),
      .now_lo_i      (now_i[RemLoW-1:0]),
      .now_hi_i      (now_mid_i),
      .hold_advance_i(hold_advance_i),
      .latency_comp_i(latency_comp_i),
      .oper_cycle_i  (oper_cycle_q),
      .step_check_i  (active_q && (phase_q == PhIdle) && !waiting_q),
      .freeze_i      (restart_held),
      .jump_i        (jump_held),
      .push_valid_i  (push_valid),
      .push_i        (push),
      .space_o       (space),
      .swap_armed_i  ((phase_q == PhArmed) && swap_near_q),
      .swap_force_i  (restart_q),
      .swap_time_i   (start_time[EndW-1:0]),
      .cut_o         (cut),
      .commit_o      (commit),
      .commit_half_o (commit_half),
      .step_o        (step),
      .gates_o       (gates_o),
      .hold_o        (hold_o),
      .index_o       (index_o),
      .head_len_i    (head_len_i),
      .open_all_i    (open_all_q),
      .open_all_ok_i (open_all_valid_q && active_q && (phase_q == PhIdle) && !waiting_q),
      .fit_o         (fit_o)
  );

  // ===========================================================================
  // Status
  // ===========================================================================

  assign active_o     = active_q;
  assign pending_o    = waiting_q || ((phase_q != PhIdle) && !restart_q);
  assign oper_base_o  = oper_base_q;
  assign oper_cycle_o = oper_cycle_q;
  assign oper_len_o   = oper_len_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  `SL_ASSERT_NEVER(a_two_writers, acc_we && copy_we, clk_i, rst_n_i)
  `SL_ASSERT_NEVER(a_read_own_write, ram_we && ram_re && (ram_waddr == ram_raddr), clk_i, rst_n_i)
  `SL_ASSERT_NEVER(a_admin_write_pending, acc_we && pending_o, clk_i, rst_n_i)
  `SL_ASSERT(a_cut_armed, cut |-> phase_q == PhArmed, clk_i, rst_n_i)
  `SL_ASSERT(a_change_time_kept, phase_q == PhArmed |-> $stable(start_time), clk_i, rst_n_i)
  `SL_ASSERT(a_commit_window, commit |-> phase_q == PhWindow, clk_i, rst_n_i)
  `SL_ASSERT(a_acc_answer, acc_req_i && acc_state_q == AccIdle |-> ##[1:8] acc_done_o, clk_i,
             rst_n_i)
`endif

endmodule
