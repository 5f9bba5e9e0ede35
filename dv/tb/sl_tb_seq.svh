// =============================================================================
// sl_tb_seq.svh: sequence generation and vector recovery model
// =============================================================================

typedef enum int {
  SeqAccept,
  SeqAcceptReset,
  SeqAcceptOutOfOrder,
  SeqAcceptAhead,
  SeqDuplicate,
  SeqRogue
} sl_tb_seq_e;

class sl_tb_seq;
  // Settings
  int          history_len[NumStreams];
  int          timeout[NumStreams];
  longint      tick_ns = SeqTickReset;

  // Recovery state
  bit          fresh[NumStreams];
  bit [15:0]   latest[NumStreams];
  bit [31:0]   history[NumStreams];
  realtime     last_accept[NumStreams];
  bit [15:0]   next_gen[NumStreams];
  bit          gen_known[NumStreams];

  // Counter bounds
  sl_tb_range_t passed[NumStreams];
  sl_tb_range_t duplicate[NumStreams];
  sl_tb_range_t out_of_order[NumStreams];
  sl_tb_range_t rogue[NumStreams];
  sl_tb_range_t lost[NumStreams];
  sl_tb_range_t resets[NumStreams];
  sl_tb_range_t drop_recovery[NumStreams];
  bit           touched[NumStreams];

  int unsigned  decisions[6];
  int unsigned  ambiguous;

  function new();
    core_reset();
  endfunction

  function void core_reset();
    tick_ns = SeqTickReset;
    for (int s = 0; s < NumStreams; s++) begin
      history_len[s] = 0;
      timeout[s]     = 0;
      fresh[s]       = 1'b1;
      latest[s]      = '0;
      history[s]     = '0;
      next_gen[s]    = '0;
      gen_known[s]   = 1'b1;
    end
    reset_counters();
  endfunction

  function void reset_counters();
    for (int s = 0; s < NumStreams; s++) begin
      passed[s]        = '{0, 0};
      duplicate[s]     = '{0, 0};
      out_of_order[s]  = '{0, 0};
      rogue[s]         = '{0, 0};
      lost[s]          = '{0, 0};
      resets[s]        = '{0, 0};
      drop_recovery[s] = '{0, 0};
    end
  endfunction

  // SEQ_CTRL: a write restarts the stream's recovery
  function void write_ctrl(int s, bit [31:0] data);
    history_len[s]    = data[5:0] == 0 ? 1 : data[5:0] > 32 ? 32 : data[5:0];
    timeout[s]        = data[31:16];
    fresh[s]          = 1'b1;
    history[s]        = '0;
  endfunction

  // ===========================================================================
  // Recovery
  // ===========================================================================

  // Ticks seen since the last accepted frame lie between elapsed / tick - 1
  // and elapsed / tick + 1, as the phase of the tick is unknown
  function int timed_out(int s, realtime now);
    real ticks;
    if (fresh[s]) return 1;
    if (timeout[s] == 0 || tick_ns == 0) return 0;
    ticks = (now - last_accept[s]) / tick_ns;
    if (ticks >= timeout[s] + 2) return 1;
    if (ticks < timeout[s] - 1) return 0;
    return -1;
  endfunction

  // Judge one frame that passed reasons 1 to 4. Returns 1 to accept.
  function bit judge(int s, bit [15:0] number, realtime now, string what);
    int         length = history_len[s];
    int         distance = int'(16'(number - latest[s]));
    int         expired = timed_out(s, now);
    sl_tb_seq_e decision;

    touched[s] = 1'b1;
    if (distance >= 32768) distance -= 65536;
    if (expired < 0) begin
      ambiguous++;
      sl_tb_log::error($sformatf("sequence model: %s arrives too close to the reset timeout of stream %0d",
                                 what, s));
    end

    if (expired != 0) begin
      decision = SeqAcceptReset;
      if (!fresh[s]) begin
        resets[s].lo++;
        resets[s].hi++;
      end
      latest[s]  = number;
      history[s] = 32'h1;
      fresh[s]   = 1'b0;
    end else if (distance >= length || -distance >= length) begin
      decision = SeqRogue;
    end else if (distance <= 0) begin
      if (history[s][-distance]) begin
        decision = SeqDuplicate;
      end else begin
        decision = SeqAcceptOutOfOrder;
        history[s][-distance] = 1'b1;
      end
    end else begin
      decision   = distance == 1 ? SeqAccept : SeqAcceptAhead;
      history[s] = (history[s] << distance) | 32'h1;
      latest[s]  = number;
      if (distance > 1) begin
        lost[s].lo += distance - 1;
        lost[s].hi += distance - 1;
      end
    end
    if (length < 32) history[s] &= (32'h1 << length) - 1;
    decisions[decision]++;

    case (decision)
      SeqRogue: begin
        rogue[s].lo++;
        rogue[s].hi++;
        drop_recovery[s].lo++;
        drop_recovery[s].hi++;
        return 1'b0;
      end
      SeqDuplicate: begin
        duplicate[s].lo++;
        duplicate[s].hi++;
        drop_recovery[s].lo++;
        drop_recovery[s].hi++;
        return 1'b0;
      end
      SeqAcceptOutOfOrder, SeqAcceptAhead: begin
        out_of_order[s].lo++;
        out_of_order[s].hi++;
      end
      default: ;
    endcase
    passed[s].lo++;
    passed[s].hi++;
    last_accept[s] = now;
    return 1'b1;
  endfunction

  // Next generated number of a stream
  function bit [15:0] generate_number(int s);
    bit [15:0] number = next_gen[s];
    touched[s]  = 1'b1;
    next_gen[s] = next_gen[s] + 1;
    return number;
  endfunction
endclass
