// xoff after a class write that moves the shared pool, under back-to-back occupancy reads

  // Pair (0, 2) holds its reserve and enough shared cells that a change of S by 20 cells takes
  // its room across a level. The register moves S in steps of 4 cells, so a step of 5 per queue
  // or pair carries the room from 88 to 68 and back, and a step of 4 stops exactly on 72 or 84.
  localparam int XOFF_POOL = 240;
  localparam int XOFF_PAIR_INGRESS = 0;
  localparam int XOFF_PAIR_EGRESS = 1;
  localparam int XOFF_PAIR_CLASS = 2;
  localparam int XOFF_OTHER_CLASS = 5;
  localparam int XOFF_PACKET_CELLS = 4;
  localparam int XOFF_ROUNDS_PER_REGISTER = 10;
  localparam int XOFF_REGISTERS = 8;
  localparam int XOFF_WATCH_CLOCKS = 64;
  localparam int XOFF_LATE_CLOCKS = 3;

  // Offset in cells per queue or pair that each round leaves on the register under test
  static int xoff_offsets[XOFF_ROUNDS_PER_REGISTER] = '{5, 0, 5, 0, 4, 0, 5, 1, 5, 0};

  // xoff of the pair at every rising edge while a round runs
  static bit xoff_watching;
  static longint xoff_sample_cycle[$];
  static bit xoff_sample_value[$];

  static task automatic xoff_sampler(input int pair);
    xoff_sample_cycle.delete();
    xoff_sample_value.delete();
    while (xoff_watching) begin
      @(posedge brl_tm_tb.clk);
      xoff_sample_cycle.push_back(cycle);
      xoff_sample_value.push_back(brl_tm_tb.xoff[pair/8][pair%8]);
    end
  endtask

  // Register under test and its value with a given offset
  static function automatic bit [15:0] xoff_register(int register_index);
    case (register_index % 4)
      0: return class_reg(REG_CLASS_MIN, register_index == 0 ? 1 : 6);
      1: return class_reg(REG_CLASS_RESERVE, XOFF_OTHER_CLASS);
      2: return class_reg(REG_CLASS_HEADROOM, XOFF_OTHER_CLASS);
      default: return class_reg(REG_CLASS_MIN, register_index == 3 ? 0 : 7);
    endcase
  endfunction

  static function automatic void xoff_apply(bit [15:0] address, int value);
    int tclass;
    tclass = (address - REG_CLASS_MODE) / 16;
    case (address[3:0])
      4'h4: class_cfg[tclass].min_cells = value;
      4'h8: class_cfg[tclass].reserve_cells = value;
      default: class_cfg[tclass].headroom_cells = value;
    endcase
  endfunction

  static function automatic int xoff_register_value(bit [15:0] address);
    int tclass;
    tclass = (address - REG_CLASS_MODE) / 16;
    case (address[3:0])
      4'h4: return class_cfg[tclass].min_cells;
      4'h8: return class_cfg[tclass].reserve_cells;
      default: return class_cfg[tclass].headroom_cells;
    endcase
  endfunction

  // Round results
  static int xoff_rounds;
  static int xoff_changes;
  static int xoff_late_rounds;
  static int xoff_old_at_response;
  static int xoff_lateness_count[int];
  static longint xoff_first_read_after[int];

  // One write with the read stream started lead clocks before it (0 to 3) or lead - 4 clocks
  // after it is presented (4 to 7)
  static task automatic xoff_round(input int round, input bit [15:0] address, input int value,
                                   input int lead, input int pair);
    bit [1:0] resp;
    bit old_xoff;
    bit new_xoff;
    int old_value;
    int old_pool;
    int new_pool;
    int lateness;
    int blocked_first;
    longint taken;
    longint answered;
    longint change;
    longint first_bad;
    bit bad_value;
    longint gap_start;
    string what;

    // Expected xoff from the model
    old_xoff = xoff_state[pair];
    old_pool = shared_pool();
    old_value = xoff_register_value(address);
    xoff_apply(address, value);
    xoff_update();
    new_xoff = xoff_state[pair];
    new_pool = shared_pool();
    what = $sformatf("class xoff, round %0d, 0x%04h %0d to %0d, S %0d to %0d, room %0d, lead %0d",
                     round, address, old_value, value, old_pool, new_pool, room(pair), lead);
    if (brl_tm_tb.xoff[pair/8][pair%8] != old_xoff)
      fail($sformatf("%s: xoff is %0d before the write, the model gives %0d", what,
                     brl_tm_tb.xoff[pair/8][pair%8], old_xoff));

    // Reads and the write
    xoff_watching = 1'b1;
    brl_tm_tb.u_axil.stream_stop = 1'b0;
    fork
      xoff_sampler(pair);
    join_none
    if (lead < 4) begin
      fork
        brl_tm_tb.u_axil.read_stream();
      join_none
      clocks(lead);
    end else begin
      fork
        begin
          clocks(lead - 4);
          brl_tm_tb.u_axil.read_stream();
        end
      join_none
    end
    write_timed(address, value, resp, taken, answered);
    clocks(XOFF_WATCH_CLOCKS);
    brl_tm_tb.u_axil.stream_stop = 1'b1;
    xoff_watching = 1'b0;
    wait fork;

    // Answer
    if (resp != 2'b00) fail($sformatf("%s: answered %0d, expected OKAY", what, resp));
    if (answered < 0 || taken < 0) begin
      fail($sformatf("%s: not answered", what));
      return;
    end
    if (answered - taken > config_answer_worst) config_answer_worst = answered - taken;
    if (answered - taken > CONFIG_APPLY_CLOCKS)
      fail($sformatf("%s: answered %0d clocks after its transfers, above %0d", what,
                     answered - taken, CONFIG_APPLY_CLOCKS));

    // xoff keeps its old value up to the write, and has the new one from the clock after the
    // response
    change = -1;
    first_bad = -1;
    foreach (xoff_sample_cycle[k]) begin
      if (first_bad < 0 && (xoff_sample_cycle[k] <= taken && xoff_sample_value[k] != old_xoff ||
                            xoff_sample_cycle[k] > answered && xoff_sample_value[k] != new_xoff)) begin
        first_bad = xoff_sample_cycle[k];
        bad_value = xoff_sample_value[k];
      end
      if (xoff_sample_value[k] != new_xoff) change = xoff_sample_cycle[k] + 1;
    end
    if (first_bad >= 0)
      fail($sformatf({"%s: xoff[%0d][%0d] is %0d in clock %0d, write taken in %0d and answered in",
                      " %0d, the model gives %0d before the write and %0d from clock %0d"}, what,
                     pair / 8, pair % 8, bad_value, first_bad, taken, answered, old_xoff, new_xoff, answered + 1));

    // Reads: the registers of the held pair, and S as old or new up to the response and new after
    gap_start = -1;
    blocked_first = 0;
    foreach (brl_tm_tb.u_axil.stream_taken_cycle[k]) begin
      if (k > 0 && brl_tm_tb.u_axil.stream_taken_cycle[k] -
          brl_tm_tb.u_axil.stream_taken_cycle[k-1] > 8 && gap_start < 0) begin
        gap_start = brl_tm_tb.u_axil.stream_taken_cycle[k-1];
        blocked_first = int'(brl_tm_tb.u_axil.stream_taken_cycle[k] - answered);
      end
      if (k >= brl_tm_tb.u_axil.stream_data.size()) break;
      xoff_check_read(what, brl_tm_tb.u_axil.stream_taken_address[k],
                      brl_tm_tb.u_axil.stream_taken_cycle[k], brl_tm_tb.u_axil.stream_data[k],
                      answered, old_pool, new_pool, pair);
    end
    if (brl_tm_tb.u_axil.stream_bad_responses != 0)
      fail($sformatf("%s: %0d stream reads answered with an error", what,
                     brl_tm_tb.u_axil.stream_bad_responses));
    if (brl_tm_tb.u_axil.stream_taken_cycle.size() == 0 ||
        brl_tm_tb.u_axil.stream_taken_cycle[$] < answered)
      fail($sformatf("%s: no occupancy read was taken after the response", what));

    // Lateness of the change against the response
    xoff_rounds++;
    if (new_xoff != old_xoff) begin
      xoff_changes++;
      lateness = int'(change - answered);
      if (!xoff_lateness_count.exists(lateness)) xoff_lateness_count[lateness] = 0;
      xoff_lateness_count[lateness]++;
      if (lateness > 1 - XOFF_LATE_CLOCKS) xoff_late_rounds++;
      if (lateness > 0) xoff_old_at_response++;
      if (!xoff_first_read_after.exists(blocked_first)) xoff_first_read_after[blocked_first] = 0;
      xoff_first_read_after[blocked_first]++;
      $display(
          "%s: xoff %0d to %0d in clock %0d, write taken %0d, answered %0d, first read after the check %0d from the response, %0d reads",
          what, old_xoff, new_xoff, change, taken, answered, blocked_first,
          brl_tm_tb.u_axil.stream_taken_cycle.size());
    end
    clocks(pick_range(8, 40));
  endtask

  static function automatic void xoff_check_read(string what, bit [15:0] address, longint taken,
                                                 bit [31:0] data, longint answered, int old_pool,
                                                 int new_pool, int pair);
    bit [31:0] expected;
    case (address)
      REG_SHARED_POOL: begin
        if (data[15:0] == new_pool || (taken <= answered && data[15:0] == old_pool)) return;
        fail($sformatf("%s: SHARED_POOL taken in %0d reads %0d, expected %s%0d (answered in %0d)",
                       what, taken, data[15:0], taken <= answered ?
                       $sformatf("%0d or ", old_pool) : "", new_pool, answered));
        return;
      end
      REG_SHARED_USED: expected = shared_used;
      REG_CELLS_USED: expected = cells_used();
      default: begin
        if (address == REG_PAIR_OCC + 4 * pair)
          expected = {16'(pair_shared[pair]), 16'(reserve_held[pair])};
        else if (address == REG_PAIR_HEADROOM + 4 * pair) expected = headroom_held[pair];
        else
          expected = {
            16'(queue_shared[queue_of(XOFF_PAIR_EGRESS, XOFF_PAIR_CLASS)]),
            16'(min_held[queue_of(XOFF_PAIR_EGRESS, XOFF_PAIR_CLASS)])
          };
      end
    endcase
    if (data != expected)
      fail($sformatf("%s: register 0x%04h taken in %0d reads 0x%0h, expected 0x%0h", what,
                     address, taken, data, expected));
  endfunction

  static task automatic test_tm_class_write_xoff();
    int pool;
    int pair;
    int shared_cells;
    int base;
    int round;
    int lead;
    bit [15:0] address;
    string histogram;
    pair = 8 * XOFF_PAIR_INGRESS + XOFF_PAIR_CLASS;

    // Class 2 lossless with alpha 1, class 5 lossless beside it, and the MIN of class 0 sized
    // so that S is XOFF_POOL
    class_cfg[XOFF_PAIR_CLASS].lossless = 1'b1;
    class_cfg[XOFF_PAIR_CLASS].reserve_cells = LARGEST_CELLS + 16;
    class_cfg[XOFF_PAIR_CLASS].headroom_cells = headroom_for(0);
    class_cfg[XOFF_OTHER_CLASS].lossless = 1'b1;
    class_cfg[XOFF_OTHER_CLASS].reserve_cells = LARGEST_CELLS + 16;
    class_cfg[XOFF_OTHER_CLASS].headroom_cells = 40;
    class_cfg[0].min_cells = 0;
    class_cfg[0].min_cells = (configured_shared() - XOFF_POOL) / PORTS;
    if (configured_shared() != XOFF_POOL)
      fail($sformatf("class xoff: the configuration gives S %0d, not %0d", configured_shared(),
                     XOFF_POOL));
    start();
    occupancy_clear();
    check_pools_exact("class xoff, start");

    // Reserve of the pair full, then shared cells until the room is 88
    pause_level[XOFF_PAIR_EGRESS][XOFF_PAIR_CLASS] = 1'b1;
    clocks(4);
    for (int k = 0; k < class_cfg[XOFF_PAIR_CLASS].reserve_cells / XOFF_PACKET_CELLS; k++) begin
      send_exact(XOFF_PAIR_INGRESS, XOFF_PAIR_EGRESS, XOFF_PAIR_CLASS,
                 XOFF_PACKET_CELLS * CELL_BYTES, pool);
      if (pool != POOL_RESERVE)
        fail($sformatf("class xoff: reserve packet %0d went to pool %0d in the model", k, pool));
    end
    shared_cells = (XOFF_POOL - LARGEST_CELLS - xon_offset) / 2;
    while (pair_shared[pair] + XOFF_PACKET_CELLS <= shared_cells) begin
      send_exact(XOFF_PAIR_INGRESS, XOFF_PAIR_EGRESS, XOFF_PAIR_CLASS,
                 XOFF_PACKET_CELLS * CELL_BYTES, pool);
      if (pool != POOL_SHARED)
        fail($sformatf("class xoff: shared packet went to pool %0d in the model", pool));
    end
    while (pair_shared[pair] < shared_cells) begin
      send_exact(XOFF_PAIR_INGRESS, XOFF_PAIR_EGRESS, XOFF_PAIR_CLASS, CELL_BYTES, pool);
      if (pool != POOL_SHARED)
        fail($sformatf("class xoff: shared packet went to pool %0d in the model", pool));
    end
    check_pair_exact(pair, "class xoff, pair filled");
    check_pools_exact("class xoff, pair filled");
    check_xoff("class xoff, pair filled");
    $display("class xoff: pair %0d holds %0d reserve and %0d shared cells, S %0d, room %0d",
             pair, reserve_held[pair], pair_shared[pair], shared_pool(), room(pair));
    if (room(pair) != LARGEST_CELLS + xon_offset || xoff_state[pair])
      fail($sformatf("class xoff: the pair starts with room %0d and xoff %0d, not %0d and 0",
                     room(pair), xoff_state[pair], LARGEST_CELLS + xon_offset));

    // Occupancy reads that the stream cycles through
    brl_tm_tb.u_axil.stream_addresses = '{
        REG_PAIR_OCC + 16'(4 * pair),
        REG_SHARED_POOL,
        REG_QUEUE_OCC + 16'(4 * queue_of(XOFF_PAIR_EGRESS, XOFF_PAIR_CLASS)),
        REG_SHARED_USED,
        REG_PAIR_HEADROOM + 16'(4 * pair),
        REG_CELLS_USED
    };

    // Rounds: each register in turn moves S away from XOFF_POOL and back
    xoff_rounds = 0;
    xoff_changes = 0;
    xoff_late_rounds = 0;
    xoff_old_at_response = 0;
    xoff_lateness_count.delete();
    xoff_first_read_after.delete();
    round = 0;
    for (int register_index = 0; register_index < XOFF_REGISTERS; register_index++) begin
      address = xoff_register(register_index);
      base = xoff_register_value(address);
      for (int step = 0; step < XOFF_ROUNDS_PER_REGISTER; step++) begin
        lead = (round + register_index) % 8;
        xoff_round(round, address, base + xoff_offsets[step], lead, pair);
        round++;
      end
    end

    // Summary
    histogram = "";
    foreach (xoff_lateness_count[lateness])
      histogram = {histogram, $sformatf(" %0d:%0d", lateness, xoff_lateness_count[lateness])};
    $display("class xoff: %0d rounds, %0d changed xoff, clocks from the response to the change%s",
             xoff_rounds, xoff_changes, histogram);
    histogram = "";
    foreach (xoff_first_read_after[offset])
      histogram = {histogram, $sformatf(" %0d:%0d", offset, xoff_first_read_after[offset])};
    $display("class xoff: first read after the check, clocks from the response%s", histogram);
    $display("class xoff: %0d rounds changed xoff in the last %0d clocks up to the clock after the response, %0d of them after the response clock",
             xoff_late_rounds, XOFF_LATE_CLOCKS, xoff_old_at_response);
    if (xoff_old_at_response == 0)
      fail({"class xoff: no round held the old xoff in the clock of the response, so the reads",
            " never built the slowest settle"});

    // The pair drains
    check_xoff("class xoff, end");
    pause_level[XOFF_PAIR_EGRESS][XOFF_PAIR_CLASS] = 1'b0;
    wait_delivered();
    clocks(SHARED_RECOMPUTE_CLOCKS + 10);
    release_delivered();
    check_pools_exact("class xoff, drained");
    check_xoff("class xoff, drained");
    check_exact_fates();
  endtask
