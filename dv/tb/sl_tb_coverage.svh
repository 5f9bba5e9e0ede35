// =============================================================================
// sl_tb_coverage.svh: cover points and their hit counters
// =============================================================================

class sl_tb_coverage;
  localparam int Receive = 0;
  localparam int Transmit = 1;
  localparam int LengthBins = 7;
  localparam int ResetPhases = 4;

  // Hit counters, the printed figures
  int unsigned start_lane[2][2];
  int unsigned length[2][LengthBins];
  longint      drop_reason[8];
  int unsigned tag_insert[2];
  int unsigned fanout[NumPorts];
  int unsigned key_place[3];
  int unsigned reset_phase[ResetPhases];

  // Covergroups for tools that merge coverage
  covergroup cg_start_lane with function sample(int direction, int lane);
    cp_direction : coverpoint direction {
      bins receive  = {Receive};
      bins transmit = {Transmit};
    }
    cp_lane : coverpoint lane {
      bins lane0 = {0};
      bins lane4 = {4};
    }
    cx_direction_lane : cross cp_direction, cp_lane;
  endgroup

  covergroup cg_length with function sample(int direction, int bytes);
    cp_direction : coverpoint direction {
      bins receive  = {Receive};
      bins transmit = {Transmit};
    }
    cp_bytes : coverpoint bytes {
      bins runt       = {[0:63]};
      bins len64      = {64};
      bins len65_127  = {[65:127]};
      bins len128_511 = {[128:511]};
      bins len512_1k  = {[512:1023]};
      bins len1k_1518 = {[1024:1518]};
      bins len1519_up = {[1519:MaxFrameLimit]};
    }
    cx_direction_bytes : cross cp_direction, cp_bytes;
  endgroup

  covergroup cg_drop with function sample(int reason);
    cp_reason : coverpoint reason {
      bins frame_error = {1};
      bins overflow    = {2};
      bins no_dest     = {3};
      bins queue_full  = {6};
      bins port_down   = {7};
    }
  endgroup

  covergroup cg_tag with function sample(bit vlan);
    cp_vlan : coverpoint vlan {
      bins untagged = {0};
      bins vlan     = {1};
    }
  endgroup

  covergroup cg_fanout with function sample(int destinations);
    cp_destinations : coverpoint destinations {
      bins one   = {1};
      bins two   = {2};
      bins three = {3};
      bins more  = {[4:7]};
    }
  endgroup

  covergroup cg_key_place with function sample(int place);
    cp_place : coverpoint place {
      bins table_a  = {0};
      bins table_b  = {1};
      bins overflow = {2};
    }
  endgroup

  covergroup cg_reset_phase with function sample(int phase);
    cp_phase : coverpoint phase {
      bins idle     = {0};
      bins preamble = {1};
      bins header   = {2};
      bins body     = {3};
    }
  endgroup

  function new();
    cg_start_lane  = new();
    cg_length      = new();
    cg_drop        = new();
    cg_tag         = new();
    cg_fanout      = new();
    cg_key_place   = new();
    cg_reset_phase = new();
  endfunction

  // ===========================================================================
  // Sampling
  // ===========================================================================

  static function int length_bin(int bytes);
    if (bytes < 64) return 0;
    if (bytes == 64) return 1;
    if (bytes <= 127) return 2;
    if (bytes <= 511) return 3;
    if (bytes <= 1023) return 4;
    if (bytes <= 1518) return 5;
    return 6;
  endfunction

  function void frame_start(int direction, int lane, int bytes);
    if (lane == 0 || lane == 4) start_lane[direction][lane/4]++;
    length[direction][length_bin(bytes)]++;
    cg_start_lane.sample(direction, lane);
    cg_length.sample(direction, bytes);
  endfunction

  // Transmit frames are counted once their length is known
  function void transmit_start(int lane);
    if (lane == 0 || lane == 4) start_lane[Transmit][lane/4]++;
    cg_start_lane.sample(Transmit, lane);
  endfunction

  function void transmit_length(int bytes);
    length[Transmit][length_bin(bytes)]++;
    cg_length.sample(Transmit, bytes);
  endfunction

  function void drops(int reason, longint count);
    drop_reason[reason] += count;
    if (count > 0) cg_drop.sample(reason);
  endfunction

  function void tag_inserted(bit vlan);
    tag_insert[vlan]++;
    cg_tag.sample(vlan);
  endfunction

  function void destinations(int count);
    if (count < 1 || count >= NumPorts) return;
    fanout[count]++;
    cg_fanout.sample(count);
  endfunction

  function void key_placed(int place);
    if (place > 2) return;
    key_place[place]++;
    cg_key_place.sample(place);
  endfunction

  // Idle, in the preamble, in the first 22 bytes, or later in the frame
  function void port_reset(int phase);
    reset_phase[phase]++;
    cg_reset_phase.sample(phase);
  endfunction

  // ===========================================================================
  // Summary
  // ===========================================================================

  function string hits(string name, int unsigned count, ref int covered, ref int total);
    total++;
    if (count > 0) covered++;
    return $sformatf(" %s=%0d", name, count);
  endfunction

  function void report(string test_name);
    string names[LengthBins] = '{"<64", "64", "65-127", "128-511", "512-1023", "1024-1518",
                                 "1519-max"};
    string line;
    int    covered = 0;
    int    total = 0;
    int    reasons[5] = '{1, 2, 3, 6, 7};

    $display("COVERAGE %s:", test_name);
    line = "  start lane  rx";
    line = {line, hits("0", start_lane[Receive][0], covered, total)};
    line = {line, hits("4", start_lane[Receive][1], covered, total), "  tx"};
    line = {line, hits("0", start_lane[Transmit][0], covered, total)};
    line = {line, hits("4", start_lane[Transmit][1], covered, total)};
    $display("%s", line);
    for (int direction = 0; direction < 2; direction++) begin
      line = direction == Receive ? "  length rx  " : "  length tx  ";
      for (int i = 1; i < LengthBins; i++)
        line = {line, hits(names[i], length[direction][i], covered, total)};
      line = {line, $sformatf(" (%s=%0d)", names[0], length[direction][0])};
      $display("%s", line);
    end
    line = "  drop reason";
    foreach (reasons[i])
      line = {line, hits($sformatf("%0d", reasons[i]), 32'(drop_reason[reasons[i]]), covered,
                         total)};
    $display("%s", line);
    line = "  tag insert ";
    line = {line, hits("untagged", tag_insert[0], covered, total)};
    line = {line, hits("vlan", tag_insert[1], covered, total)};
    $display("%s", line);
    line = "  fan-out    ";
    for (int i = 1; i < NumPorts; i++)
      line = {line, hits($sformatf("%0d", i), fanout[i], covered, total)};
    $display("%s", line);
    line = "  key place  ";
    line = {line, hits("A", key_place[0], covered, total)};
    line = {line, hits("B", key_place[1], covered, total)};
    line = {line, hits("overflow", key_place[2], covered, total)};
    $display("%s", line);
    line = "  port reset ";
    line = {line, hits("idle", reset_phase[0], covered, total)};
    line = {line, hits("preamble", reset_phase[1], covered, total)};
    line = {line, hits("header", reset_phase[2], covered, total)};
    line = {line, hits("body", reset_phase[3], covered, total)};
    $display("%s", line);
    $display("COVERAGE %s: %0d of %0d bins hit", test_name, covered, total);
  endfunction
endclass
