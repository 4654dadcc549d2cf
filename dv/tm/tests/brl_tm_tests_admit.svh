// Admission, PFC, configuration and error tests

  // Settled sends
  // One packet at a time, with the block left to settle, so that the exact
  // admission model in the reference package gives its pool.
  static int exact_ids[$];

  static task automatic send_settled(input int ingress, input int egress, input int tclass,
                                     input int length, input int bytes = -1,
                                     input bit error = 1'b0, output int id);
    longint waited;
    id = send(ingress, egress, tclass, length, bytes, error);
    waited = 0;
    while (packets[id].state != ST_SENT && waited < 20_000) begin
      clocks(1);
      waited++;
    end
    if (packets[id].state != ST_SENT)
      fail($sformatf("packet %0d from ingress %0d not taken in 20,000 clocks", id, ingress));
    clocks(packets[id].last_reason != NO_REASON ? 2 * LARGEST_CELLS + 64 : 24);
  endtask

  // Sends one packet and applies it to the exact model, which also gives
  // the packet its expected fate
  static task automatic send_exact(input int ingress, input int egress, input int tclass,
                                   input int length, output int pool, input int bytes = -1,
                                   input bit error = 1'b0);
    int id;
    longint waited;
    send_settled(ingress, egress, tclass, length, bytes, error, id);
    exact_ids.push_back(id);
    packets[id].exact = 1'b1;
    pool = POOL_DROP;
    if (packets[id].first_reason != NO_REASON) return;
    pool = admit(id);
    packets[id].may_refuse = (pool == POOL_DROP);
    if (packets[id].last_reason != NO_REASON) release_cells(id);

    // A packet for a queue that is not paused leaves at once, and the model
    // releases it once it has left
    else if (pool != POOL_DROP && egress < PORTS && !pause_level[egress][tclass]) begin
      waited = 0;
      while (packets[id].state != ST_DELIVERED && waited < 20_000) begin
        clocks(4);
        waited += 4;
      end
      clocks(8);
      if (packets[id].state == ST_DELIVERED) release_cells(id);
    end
    xoff_update();
  endtask

  // Delivered packets leave the exact model
  static function automatic void release_delivered();
    foreach (exact_ids[k])
    if (packets[exact_ids[k]].state == ST_DELIVERED) release_cells(exact_ids[k]);
    xoff_update();
  endfunction

  // Exact fates: a packet that the model refused never arrives, and every
  // other clean packet does
  static function automatic void check_exact_fates();
    int id;
    foreach (exact_ids[k]) begin
      id = exact_ids[k];
      if (packets[id].first_reason != NO_REASON || packets[id].last_reason != NO_REASON) continue;
      if (packets[id].may_refuse && packets[id].state == ST_DELIVERED)
        fail($sformatf("packet %0d of queue %0d was delivered, but the model refused it", id,
                       queue_of(packets[id].egress, packets[id].tclass)));
      if (!packets[id].may_refuse && packets[id].state != ST_DELIVERED)
        fail($sformatf("packet %0d of queue %0d was not delivered, but the model admitted it", id,
                       queue_of(packets[id].egress, packets[id].tclass)));
    end
  endfunction

  static task automatic check_xoff(input string where);
    bit [31:0] data;
    for (int pair = 0; pair < PAIRS; pair++)
    if (brl_tm_tb.xoff[pair/8][pair%8] != xoff_state[pair])
      fail($sformatf("%s: xoff[%0d][%0d] is %0d, the model's room %0d gives %0d", where, pair / 8,
                     pair % 8, brl_tm_tb.xoff[pair/8][pair%8], room(pair), xoff_state[pair]));
    reg_read(REG_XOFF, data);
    if (data != brl_tm_tb.xoff)
      fail($sformatf("%s: XOFF reads 0x%08h, the port shows 0x%08h", where, data, brl_tm_tb.xoff));
  endtask

  static task automatic check_pair_exact(input int pair, input string where);
    reg_expect(REG_PAIR_OCC + 4 * pair, '1, {16'(pair_shared[pair]), 16'(reserve_held[pair])},
               $sformatf("%s PAIR_OCC[%0d]", where, pair));
    reg_expect(REG_PAIR_HEADROOM + 4 * pair, 32'hFFFF, headroom_held[pair],
               $sformatf("%s PAIR_HEADROOM[%0d]", where, pair));
  endtask

  static task automatic check_queue_exact(input int q, input string where);
    reg_expect(REG_QUEUE_OCC + 4 * q, '1, {16'(queue_shared[q]), 16'(min_held[q])},
               $sformatf("%s QUEUE_OCC[%0d]", where, q));
  endtask

  static task automatic check_pools_exact(input string where);
    reg_expect(REG_SHARED_USED, 32'hFFFF, shared_used, {where, " SHARED_USED"});
    reg_expect(REG_CELLS_USED, 32'hFFFF, cells_used(), {where, " CELLS_USED"});
    reg_expect(REG_SHARED_POOL, 32'hFFFF, shared_pool(), {where, " SHARED_POOL"});
  endtask

  // Exact model snapshots
  static int saved_min_held[QUEUES];
  static int saved_queue_shared[QUEUES];
  static int saved_queue_cells[QUEUES];
  static int saved_reserve_held[PAIRS];
  static int saved_pair_shared[PAIRS];
  static int saved_headroom_held[PAIRS];
  static int saved_shared_used;
  static int saved_pool_of[int];

  static function automatic void model_save();
    saved_min_held = min_held;
    saved_queue_shared = queue_shared;
    saved_queue_cells = queue_cells;
    saved_reserve_held = reserve_held;
    saved_pair_shared = pair_shared;
    saved_headroom_held = headroom_held;
    saved_shared_used = shared_used;
    saved_pool_of = pool_of;
  endfunction

  static function automatic void model_restore();
    min_held = saved_min_held;
    queue_shared = saved_queue_shared;
    queue_cells = saved_queue_cells;
    reserve_held = saved_reserve_held;
    pair_shared = saved_pair_shared;
    headroom_held = saved_headroom_held;
    shared_used = saved_shared_used;
    pool_of = saved_pool_of;
  endfunction

  static function automatic bit fall_allowed(int pair);
    return room(pair) >= LARGEST_CELLS + xon_offset && headroom_held[pair] == 0;
  endfunction

  // Fall of xoff while packets drain
  // When xoff fell, the packets whose last beat had left 8 clocks before were
  // released, and at most those started up to 64 clocks after. The fall must
  // be allowed with the most releases, and it must come soon after the
  // releases that surely happened first allow it.
  static task automatic check_fall(input int pair, input int ids[$], input string where);
    longint fall;
    longint allowed_from;
    int order[$];
    int surely;
    int at_most;
    fall = xoff_fall_cycle[pair/8][pair%8];
    if (fall < 0) begin
      fail($sformatf("%s: xoff[%0d][%0d] never fell", where, pair / 8, pair % 8));
      return;
    end
    model_save();
    at_most = 0;
    foreach (ids[k])
    if (packets[ids[k]].state == ST_DELIVERED && packets[ids[k]].first_out <= fall + 64) begin
      release_cells(ids[k]);
      at_most++;
    end
    if (!fall_allowed(pair))
      fail($sformatf("%s: xoff[%0d][%0d] fell at %0d, but with all %0d packets started by then released the room is %0d",
                     where, pair / 8, pair % 8, fall, at_most, room(pair)));
    model_restore();
    foreach (ids[k]) if (packets[ids[k]].state == ST_DELIVERED) order.push_back(ids[k]);
    order.sort(x) with (packets[x].last_out);
    allowed_from = -1;
    surely = 0;
    foreach (order[k]) begin
      release_cells(order[k]);
      if (packets[order[k]].last_out <= fall - 8) surely++;
      if (allowed_from < 0 && fall_allowed(pair)) allowed_from = packets[order[k]].last_out;
    end
    if (allowed_from >= 0 && fall > allowed_from + 64 + XOFF_FOLLOW)
      fail($sformatf("%s: xoff[%0d][%0d] fell at %0d, though the releases by %0d allowed it",
                     where, pair / 8, pair % 8, fall, allowed_from));
    xoff_update();
    $display("%s: xoff[%0d][%0d] fell at %0d, with %0d to %0d of %0d packets released, allowed from %0d",
             where, pair / 8, pair % 8, fall, surely, at_most, ids.size(), allowed_from);
  endtask

  // xoff at the reserve, threshold, headroom and buffer edges
  static task automatic test_tm_xoff_edges();
    int pool;
    int pair;
    int q;
    int ids[$];
    int lossy_ids[$];
    int pool_before;
    int rises;
    int refusals;
    class_cfg[2].lossless = 1'b1;
    class_cfg[2].reserve_cells = LARGEST_CELLS + 16;
    class_cfg[2].headroom_cells = 200;
    class_cfg[0].egress_alpha = 9;
    start();
    occupancy_clear();
    pair = 8 * 0 + 2;
    q = queue_of(1, 2);

    // Pair (0, 2) through its reserve, the threshold and its headroom to a drop
    pause_level[1][2] = 1'b1;
    pool_before = POOL_RESERVE;
    rises = 0;
    for (int k = 0; k < 4 * CELLS; k++) begin
      send_exact(0, 1, 2, CELL_BYTES, pool);
      ids.push_back(exact_ids[$]);
      check_xoff($sformatf("xoff edges, packet %0d into pool %0d", k, pool));
      if (pool != pool_before || k % 32 == 0) begin
        check_pair_exact(pair, $sformatf("xoff edges, packet %0d", k));
        check_queue_exact(q, $sformatf("xoff edges, packet %0d", k));
        check_pools_exact($sformatf("xoff edges, packet %0d", k));
        $display("xoff edges: packet %0d into pool %0d, room %0d, headroom %0d, xoff %0d", k, pool,
                 room(pair), headroom_held[pair], xoff_state[pair]);
      end
      pool_before = pool;
      if (pool == POOL_DROP) break;
    end
    if (pool != POOL_DROP) fail("xoff edges: the pair never reached a lossless drop");
    refuse_pair_allowed[pair] = 1'b1;

    // A largest packet that does not fit the headroom is refused too
    send_exact(0, 1, 2, LARGEST_BYTES, pool);
    if (pool != POOL_DROP) fail("xoff edges: a largest packet fit a full headroom");

    // Drain, and the fall at room 72 + X with the headroom empty
    pause_level[1][2] = 1'b0;
    wait_delivered();
    clocks(200);
    for (int k = 0; k < ids.size(); k++)
    if (pool_of.exists(ids[k]) && pool_of[ids[k]] == POOL_DROP) begin
      ids.delete(k);
      k--;
    end
    check_fall(pair, ids, "xoff edges, own drain");
    check_exact_fates();
    check_xoff("xoff edges, after the drain");

    // Pair (3, 2) holds 40 reserve cells while two lossy queues with alpha 8
    // fill the shared pool to within about S / 17. Its room is 48 plus
    // alpha (S - used), so with alpha times S between 40 and 408 it rises
    // near the top and falls again as the queues drain: alpha 1/8 in the
    // small build and 1/64 in the large one.
    class_cfg[2].ingress_alpha = LARGE_BUILD ? 0 : 3;
    reg_write(class_reg(REG_CLASS_MODE, 2), mode_word(2));
    pause_level[1][2] = 1'b1;
    pause_level[2][0] = 1'b1;
    pause_level[3][0] = 1'b1;
    ids.delete();
    pair = 8 * 3 + 2;
    for (int k = 0; k < 40; k++) begin
      send_exact(3, 1, 2, CELL_BYTES, pool);
      ids.push_back(exact_ids[$]);
    end
    check_xoff("buffer edge, reserve held");
    refusals = 0;
    for (int k = 0; k < 2 * CELLS && refusals < 2; k++) begin
      send_exact(1, 2 + k % 2, 0, CELL_BYTES, pool);
      if (pool != POOL_DROP) lossy_ids.push_back(exact_ids[$]);
      refusals = (pool == POOL_DROP) ? refusals + 1 : 0;
      check_xoff($sformatf("buffer edge, lossy packet %0d into pool %0d", k, pool));
    end
    check_pools_exact("buffer edge, full");
    if (!xoff_state[pair]) fail("buffer edge: a full buffer did not pause a pair short of room");
    pause_level[2][0] = 1'b0;
    pause_level[3][0] = 1'b0;
    wait_delivered();
    clocks(200);
    check_fall(pair, lossy_ids, "buffer edge, lossy drain");
    pause_level[1][2] = 1'b0;
    wait_delivered();
    clocks(200);
    release_delivered();
    check_xoff("xoff edges, end");
    check_exact_fates();
  endtask

  // Incast of three ports into one on a lossless class
  static int incast_delay;

  static function automatic void incast_packet(int port);
    int length;
    if (port == 0) begin
      void'(send(0, 1, 3, pick_range(64, 1500)));
      return;
    end
    case ($urandom_range(9))
      0, 1, 2: length = pick_range(1, 32);
      3, 4, 5, 6: length = pick_range(64, 1500);
      default: length = pick_range(1500, 9216);
    endcase
    if ($urandom_range(9) < 7) void'(send(port, 0, 3, length));
    else void'(send(port, 0, 1, pick_range(64, 1500)));
  endfunction

  static task automatic incast_feeder(input int port);
    while (feeding) begin
      while (feeding && port_waiting(port) < 16) incast_packet(port);
      clocks(8);
    end
  endtask

  static task automatic incast(input bit one_ignores);
    int rises;
    bit [31:0] data;
    incast_delay = 100;
    class_cfg[3].lossless = 1'b1;
    class_cfg[3].reserve_cells = LARGEST_CELLS + 16;
    class_cfg[3].headroom_cells = headroom_for(incast_delay);
    $display("incast: R %0d, HR %0d for a response of %0d clocks, S %0d",
             class_cfg[3].reserve_cells, class_cfg[3].headroom_cells, incast_delay,
             configured_shared());
    start();
    for (int p = 0; p < PORTS; p++) begin
      xoff_mode[p] = XOFF_HONOUR;
      xoff_delay[p] = incast_delay;
    end
    refuse_allowed[queue_of(0, 1)] = 1'b1;
    if (one_ignores) begin
      xoff_mode[3] = XOFF_IGNORE;
      refuse_pair_allowed[8*3+3] = 1'b1;
      reg_write(REG_IRQ_MASK, ERROR_LOSSLESS);
    end
    feeding = 1'b1;
    for (int p = 0; p < PORTS; p++) begin
      automatic int port = p;
      fork
        incast_feeder(port);
      join_none
    end
    clocks(LARGE_BUILD ? 150_000 : 60_000);
    feeding = 1'b0;
    wait_sent();
    wait_delivered();
    clocks(200);
    rises = 0;
    for (int p = 1; p < PORTS; p++) begin
      $display("incast: xoff[%0d][3] rose %0d times", p, xoff_rises[p][3]);
      rises += xoff_rises[p][3];
    end
    if (rises == 0) fail("incast: xoff never rose, so the test did not reach the headroom");
    for (int p = 0; p < PORTS; p++) begin
      reg_read(REG_PAIR_PEAK + 4 * (8 * p + 3), data);
      $display("incast: pair (%0d, 3) peak %0d cells", p, data[15:0]);
    end
    if (one_ignores) begin
      reg_read(REG_PAIR_LOSSLESS_DROPS + 4 * (8 * 3 + 3), data);
      $display("incast: %0d lossless drops of the sender that ignores xoff", data);
      if (data == 0) fail("incast: the sender that ignores xoff lost nothing, so nothing was tested");
      reg_read(REG_ERROR, data);
      if (!data[0]) fail("incast: ERROR[0] is clear after lossless drops");
      if (!brl_tm_tb.irq) fail("incast: irq is low with ERROR[0] set and enabled");
      reg_write(REG_ERROR, ERROR_LOSSLESS);
      clocks(4);
      reg_read(REG_ERROR, data);
      if (data[0]) fail("incast: ERROR[0] still set after a write of 1");
      if (brl_tm_tb.irq) fail("incast: irq still high after ERROR[0] was cleared");
      error_check = 1'b0;
    end
  endtask

  static task automatic test_tm_incast_lossless();
    incast(1'b0);
  endtask

  static task automatic test_tm_incast_ignore();
    incast(1'b1);
  endtask

  // Configuration changed under traffic
  static function automatic void config_packet(int port);
    int tclass;
    tclass = pick_range(0, 5);
    void'(send(port, pick_range(0, 3), tclass, pick_range(64, 2000)));
  endfunction

  static task automatic config_feeder(input int port);
    while (feeding) begin
      while (feeding && port_waiting(port) < 16) config_packet(port);
      clocks(8);
    end
  endtask

  // The model's configuration holds the value written. The check of S runs
  // over the counts after the write, so a write must be accepted when even
  // the largest held reserves leave S at zero or above, and refused when the
  // configured sizes alone take S below zero. In between either answer is
  // allowed.
  static task automatic config_change(input bit [15:0] address, input bit [31:0] data,
                                      output bit accepted);
    bit [1:0] resp;
    bit must_accept;
    bit must_refuse;
    must_accept = config_legal() && shared_floor() >= 0;
    must_refuse = !config_legal();
    brl_tm_tb.u_axil.write(address, data, resp);
    check_answer(address);
    accepted = (resp == 2'b00);
    if (must_accept && !accepted)
      fail($sformatf("config: write 0x%04h <= 0x%0h refused, though S is at least %0d with every held reserve",
                     address, data, shared_floor()));
    if (must_refuse && accepted)
      fail($sformatf("config: write 0x%04h <= 0x%0h accepted, though the configured sizes give S %0d",
                     address, data, configured_shared()));
    if (!accepted) error_expected |= ERROR_REFUSED;
    else config_high_update();
  endtask

  static task automatic test_tm_config_traffic();
    bit accepted;
    int changes;
    int refused;
    int value;
    class_cfg[3].lossless = 1'b1;
    class_cfg[3].reserve_cells = LARGEST_CELLS + 16;
    class_cfg[3].headroom_cells = headroom_for(50);
    class_cfg[4].reserve_cells = LARGEST_CELLS + 16;
    class_cfg[4].headroom_cells = 40;
    start();
    bounds_valid = 1'b0;
    mode_changing[4] = 1'b1;
    for (int q = 0; q < QUEUES; q++) refuse_allowed[q] = (q % CLASSES) != 3;
    for (int p = 0; p < PORTS; p++) begin
      refuse_pair_allowed[8*p+4] = 1'b1;
      xoff_mode[p] = XOFF_HONOUR;
      xoff_delay[p] = 50;
      ready_percent[p] = 60;
    end
    feeding = 1'b1;
    for (int p = 0; p < PORTS; p++) begin
      automatic int port = p;
      fork
        config_feeder(port);
      join_none
    end
    changes = 0;
    refused = 0;
    for (int step = 0; step < 25; step++) begin
      clocks(3000);
      case (step % 5)
        0: begin
          value = class_cfg[1].egress_alpha;
          class_cfg[1].egress_alpha = pick_range(0, 9);
          config_change(class_reg(REG_CLASS_MODE, 1), mode_word(1), accepted);
          if (!accepted) class_cfg[1].egress_alpha = value;
        end
        1: begin
          value = class_cfg[0].min_cells;
          class_cfg[0].min_cells = pick_range(0, 24);
          config_change(class_reg(REG_CLASS_MIN, 0), class_cfg[0].min_cells, accepted);
          if (!accepted) class_cfg[0].min_cells = value;
        end
        2: begin
          value = class_cfg[4].headroom_cells;
          class_cfg[4].headroom_cells = pick_range(0, 40);
          config_change(class_reg(REG_CLASS_HEADROOM, 4), class_cfg[4].headroom_cells, accepted);
          if (!accepted) class_cfg[4].headroom_cells = value;
        end
        3: begin
          class_cfg[4].lossless = !class_cfg[4].lossless;
          config_change(class_reg(REG_CLASS_MODE, 4), mode_word(4), accepted);
          if (!accepted) class_cfg[4].lossless = !class_cfg[4].lossless;
        end
        default: begin
          value = class_cfg[3].ingress_alpha;
          class_cfg[3].ingress_alpha = pick_range(0, 9);
          config_change(class_reg(REG_CLASS_MODE, 3), mode_word(3), accepted);
          if (!accepted) class_cfg[3].ingress_alpha = value;
        end
      endcase
      changes++;
      if (!accepted) refused++;
    end
    feeding = 1'b0;
    $display("config: %0d changes under traffic, %0d refused", changes, refused);
    if (class_cfg[4].lossless) begin
      class_cfg[4].lossless = 1'b0;
      reg_write(class_reg(REG_CLASS_MODE, 4), mode_word(4));
    end
  endtask

  // Refused configurations on their exact boundaries
  static task automatic expect_config(input bit [15:0] address, input bit [31:0] data,
                                      input bit refused, input bit [31:0] kept = 0);
    bit [31:0] seen;
    reg_write_expect(address, data, refused);
    if (refused) begin
      reg_read(address, seen);
      if (seen != kept)
        fail($sformatf("refused write 0x%04h: register reads 0x%0h, expected the old 0x%0h",
                       address, seen, kept));
    end
  endtask

  static task automatic test_tm_config_refused();
    int hr;
    int id;
    bit [31:0] data;
    start();
    reg_write(REG_IRQ_MASK, ERROR_REFUSED);

    // MIN: S of exactly 0, then -4
    for (int c = 0; c < CLASSES; c++) begin
      expect_config(class_reg(REG_CLASS_MIN, c), CELLS / 32, 1'b0);
      class_cfg[c].min_cells = CELLS / 32;
    end
    reg_expect(REG_SHARED_POOL, 32'hFFFF, 0, "MIN boundary SHARED_POOL");
    if (brl_tm_tb.irq) fail("irq high before any refusal");
    expect_config(class_reg(REG_CLASS_MIN, 5), CELLS / 32 + 1, 1'b1, CELLS / 32);
    reg_expect(REG_ERROR, ERROR_REFUSED, ERROR_REFUSED, "ERROR after a refusal");
    clocks(2);
    if (!brl_tm_tb.irq) fail("irq low after a refusal with IRQ_MASK[1] set");
    reg_write(REG_ERROR, ERROR_REFUSED);
    clocks(2);
    reg_expect(REG_ERROR, ERROR_REFUSED, 0, "ERROR after its clear");
    if (brl_tm_tb.irq) fail("irq high after ERROR[1] was cleared");
    for (int c = 0; c < CLASSES; c++) begin
      expect_config(class_reg(REG_CLASS_MIN, c), 8, 1'b0);
      class_cfg[c].min_cells = 8;
    end

    // R against 72 + X
    expect_config(class_reg(REG_CLASS_RESERVE, 2), LARGEST_CELLS + 15, 1'b0);
    expect_config(class_reg(REG_CLASS_MODE, 2), CLASS_MODE_RESET | 1, 1'b1, CLASS_MODE_RESET);
    expect_config(class_reg(REG_CLASS_RESERVE, 2), LARGEST_CELLS + 16, 1'b0);
    expect_config(class_reg(REG_CLASS_MODE, 2), CLASS_MODE_RESET | 1, 1'b0);
    class_cfg[2].lossless = 1'b1;
    class_cfg[2].reserve_cells = LARGEST_CELLS + 16;
    expect_config(class_reg(REG_CLASS_RESERVE, 2), LARGEST_CELLS + 15, 1'b1, LARGEST_CELLS + 16);
    expect_config(REG_XON_OFFSET, 17, 1'b1, 16);
    expect_config(REG_XON_OFFSET, 15, 1'b0);
    xon_offset = 15;
    expect_config(class_reg(REG_CLASS_RESERVE, 2), LARGEST_CELLS + 15, 1'b0);
    class_cfg[2].reserve_cells = LARGEST_CELLS + 15;

    // HR: S of exactly 0, then -4
    hr = configured_shared() / PORTS;
    expect_config(class_reg(REG_CLASS_HEADROOM, 2), hr, 1'b0);
    class_cfg[2].headroom_cells = hr;
    reg_expect(REG_SHARED_POOL, 32'hFFFF, 0, "HR boundary SHARED_POOL");
    expect_config(class_reg(REG_CLASS_HEADROOM, 2), hr + 1, 1'b1, hr);

    // Alpha codes, MTU and values above the buffer
    expect_config(class_reg(REG_CLASS_MODE, 4), CLASS_MODE_RESET & ~32'hF0 | 32'h90, 1'b0);
    class_cfg[4].egress_alpha = 9;
    expect_config(class_reg(REG_CLASS_MODE, 4), CLASS_MODE_RESET & ~32'hF0 | 32'hA0, 1'b1,
                  CLASS_MODE_RESET & ~32'hF0 | 32'h90);
    expect_config(class_reg(REG_CLASS_MODE, 5), CLASS_MODE_RESET & ~32'hF00 | 32'hA00, 1'b1,
                  CLASS_MODE_RESET);
    expect_config(REG_MTU, 0, 1'b1, LARGEST_BYTES);
    expect_config(REG_MTU, LARGEST_BYTES + 1, 1'b1, LARGEST_BYTES);
    expect_config(REG_MTU, 1500, 1'b0);
    mtu = 1500;
    expect_config(REG_XON_OFFSET, CELLS + 1, 1'b1, 15);
    expect_config(class_reg(REG_CLASS_RESERVE, 6), CELLS + 1, 1'b1, 0);

    // Writes to read-only and unlisted addresses answer SLVERR and leave ERROR alone
    reg_write(REG_ERROR, ERROR_REFUSED);
    error_expected &= ~ERROR_REFUSED;
    reg_write_expect(REG_ID, 0, 1'b1, 1'b0);
    reg_write_expect(16'h3000, 0, 1'b1, 1'b0);
    reg_write_expect(REG_XOFF, 0, 1'b1, 1'b0);
    reg_expect(REG_ID, '1, ID_VALUE, "ID after a write");
    reg_expect(REG_ERROR, ERROR_REFUSED, 0, "ERROR after writes to read-only addresses");

    // The block still forwards under the configuration that stayed
    for (int p = 0; p < PORTS; p++) begin
      void'(send(p, (p + 2) % PORTS, 2, 1500));
      void'(send(p, (p + 1) % PORTS, 4, 1501));
      void'(send(p, (p + 3) % PORTS, 0, 700));
    end
    wait_sent();
    wait_delivered();

    // Back to a full MTU and a headroom that leaves room for the probe
    expect_config(REG_MTU, LARGEST_BYTES, 1'b0);
    mtu = LARGEST_BYTES;
  endtask

  // Alpha 8 on two paused lossy queues
  static task automatic test_tm_alpha8_paused();
    int pool;
    int admitted;
    int expected;
    bit [31:0] data;
    class_cfg[0].egress_alpha = 9;
    class_cfg[1].egress_alpha = 9;
    start();
    occupancy_clear();

    // One packet at a time: exactly what fits S is taken
    pause_level[2][0] = 1'b1;
    pause_level[3][1] = 1'b1;
    admitted = 0;
    for (int k = 0; k < 2 * CELLS / LARGEST_CELLS; k++) begin
      send_exact(k % PORTS, (k % 2) ? 3 : 2, k % 2, LARGEST_BYTES, pool);
      if (pool != POOL_DROP) admitted++;
    end
    check_pools_exact("alpha 8, settled");
    reg_read(REG_CELLS_PEAK, data);
    if (data[15:0] > CELLS) fail($sformatf("alpha 8: CELLS_PEAK %0d above the buffer", data[15:0]));
    $display("alpha 8: %0d largest packets admitted one at a time, %0d cells of S %0d", admitted,
             admitted * LARGEST_CELLS, shared_pool());
    pause_level[2][0] = 1'b0;
    pause_level[3][1] = 1'b0;
    wait_delivered();
    clocks(200);
    release_delivered();
    check_exact_fates();

    // All ports at once, with the peaks read against the buffer
    refuse_allowed[queue_of(2, 0)] = 1'b1;
    refuse_allowed[queue_of(3, 1)] = 1'b1;
    reg_write(REG_CONTROL, CONTROL_RESET | 32'h2_0000);
    pause_level[2][0] = 1'b1;
    pause_level[3][1] = 1'b1;
    for (int k = 0; k < 3 * CELLS / LARGEST_CELLS; k++)
      void'(send(k % PORTS, (k / PORTS % 2) ? 3 : 2, k / PORTS % 2, LARGEST_BYTES));
    wait_sent();
    clocks(200);
    reg_read(REG_CELLS_PEAK, data);
    $display("alpha 8: CELLS_PEAK %0d with all ports at once", data[15:0]);
    if (data[15:0] > CELLS) fail($sformatf("alpha 8: CELLS_PEAK %0d above the buffer", data[15:0]));
    reg_read(REG_SHARED_PEAK, data);
    if (data[15:0] > configured_shared())
      fail($sformatf("alpha 8: SHARED_PEAK %0d above S %0d", data[15:0], configured_shared()));
    pause_level[2][0] = 1'b0;
    pause_level[3][1] = 1'b0;
    wait_delivered();
  endtask

  // High-water marks cleared while cells are held
  static task automatic check_peaks(input string where);
    for (int q = 0; q < QUEUES; q++)
      reg_expect(REG_QUEUE_PEAK + 4 * q, 32'hFFFF, queue_peak[q],
                 $sformatf("%s QUEUE_PEAK[%0d]", where, q));
    for (int pair = 0; pair < PAIRS; pair++)
      reg_expect(REG_PAIR_PEAK + 4 * pair, 32'hFFFF, pair_peak[pair],
                 $sformatf("%s PAIR_PEAK[%0d]", where, pair));
    reg_expect(REG_SHARED_PEAK, 32'hFFFF, shared_peak, {where, " SHARED_PEAK"});
    reg_expect(REG_CELLS_PEAK, 32'hFFFF, cells_peak, {where, " CELLS_PEAK"});
  endtask

  static task automatic test_tm_peak_clear();
    int pool;
    start();
    occupancy_clear();

    // Six packets of 1,000 to 4,000 bytes held with every class paused, in
    // two queues and three pairs
    for (int p = 0; p < PORTS; p++)
    for (int c = 0; c < CLASSES; c++) pause_level[p][c] = 1'b1;
    clocks(4);
    for (int k = 0; k < 6; k++) send_exact(k % 3, 2 * (k % 2), 5, pick_range(1000, 4000), pool);
    $display("peak clear: %0d cells held, %0d of them shared", cells_used(), shared_used);
    check_pools_exact("peak clear, held");
    check_peaks("peak clear, held");

    // Clear with no admission after it: every mark reads zero
    reg_write(REG_CONTROL, CONTROL_RESET | 32'h0002_0000);
    peak_clear();
    reg_expect(REG_CONTROL, '1, CONTROL_RESET, "peak clear, CONTROL");
    check_pools_exact("peak clear, after the clear");
    check_peaks("peak clear, after the clear");

    // Drained, then one two-cell packet, which MIN takes
    for (int p = 0; p < PORTS; p++)
    for (int c = 0; c < CLASSES; c++) pause_level[p][c] = 1'b0;
    wait_delivered();
    clocks(200);
    release_delivered();
    check_pools_exact("peak clear, drained");
    check_peaks("peak clear, drained");
    send_exact(1, 3, 2, 2 * CELL_BYTES, pool);
    check_peaks("peak clear, two-cell packet");

    // A paused queue past its MIN: one shared packet, then one in MIN
    pause_level[1][6] = 1'b1;
    clocks(4);
    send_exact(2, 1, 6, 12 * CELL_BYTES, pool);
    send_exact(3, 1, 6, 4 * CELL_BYTES, pool);
    check_peaks("peak clear, shared then MIN");
    pause_level[1][6] = 1'b0;
    wait_delivered();
    clocks(200);
    release_delivered();
    check_pools_exact("peak clear, end");
    check_exact_fates();
  endtask

  // MIN and HR removed, and a lossless class made lossy, while they hold cells
  // An accepted write is answered once it applies everywhere, so the shared
  // pool is read right after each response. A release grows S only up to 100
  // clocks later, so the drains wait for that.
  static task automatic test_tm_reserve_removed();
    int pool;
    int pair;
    class_cfg[0].min_cells = 100;
    class_cfg[3].lossless = 1'b1;
    class_cfg[3].reserve_cells = LARGEST_CELLS + 16;
    class_cfg[3].headroom_cells = 200;
    class_cfg[3].ingress_alpha = 0;
    start();
    occupancy_clear();
    check_pools_exact("removed, start");

    // MIN of queue (0, 0) full, then MIN removed: S grows by the idle queues only
    pause_level[0][0] = 1'b1;
    for (int k = 0; k < 100; k++) send_exact(1, 0, 0, CELL_BYTES, pool);
    check_queue_exact(queue_of(0, 0), "removed, MIN full");
    reg_write(class_reg(REG_CLASS_MIN, 0), 0);
    class_cfg[0].min_cells = 0;
    check_pools_exact("removed, MIN 0 while held");

    // Pair (1, 3) into its headroom, then HR removed
    pause_level[2][3] = 1'b1;
    pair = 8 * 1 + 3;
    for (int k = 0; k < 4 * CELLS && headroom_held[pair] < 50; k++)
      send_exact(1, 2, 3, CELL_BYTES, pool);
    check_pair_exact(pair, "removed, headroom held");
    reg_write(class_reg(REG_CLASS_HEADROOM, 3), 0);
    class_cfg[3].headroom_cells = 0;
    check_pools_exact("removed, HR 0 while held");

    // Class 3 made lossy while its reserve holds cells
    class_cfg[3].lossless = 1'b0;
    reg_write(class_reg(REG_CLASS_MODE, 3), mode_word(3));
    xoff_update();
    check_pools_exact("removed, class 3 lossy while held");
    check_xoff("removed, class 3 lossy");

    // S grows as the cells drain, and only then
    pause_level[0][0] = 1'b0;
    wait_delivered();
    clocks(SHARED_RECOMPUTE_CLOCKS + 10);
    release_delivered();
    check_pools_exact("removed, queue (0, 0) drained");
    pause_level[2][3] = 1'b0;
    wait_delivered();
    clocks(SHARED_RECOMPUTE_CLOCKS + 10);
    release_delivered();
    check_pools_exact("removed, all drained");
    check_exact_fates();
  endtask

  // Idle lossless pairs beside congested lossy queues, under every ingress alpha
  static task automatic test_tm_idle_pairs();
    class_cfg[2].lossless = 1'b1;
    class_cfg[2].reserve_cells = LARGEST_CELLS + 16;
    class_cfg[2].headroom_cells = 100;
    class_cfg[5].lossless = 1'b1;
    class_cfg[5].reserve_cells = LARGEST_CELLS + 16;
    class_cfg[5].headroom_cells = 100;
    class_cfg[0].egress_alpha = 9;
    start();
    refuse_allowed[queue_of(0, 0)] = 1'b1;
    refuse_allowed[queue_of(0, 1)] = 1'b1;
    for (int code = 0; code <= 9; code++) begin
      class_cfg[2].ingress_alpha = code;
      class_cfg[5].ingress_alpha = 9 - code;
      reg_write(class_reg(REG_CLASS_MODE, 2), mode_word(2));
      reg_write(class_reg(REG_CLASS_MODE, 5), mode_word(5));
      pause_level[0][0] = 1'b1;
      pause_level[0][1] = 1'b1;
      for (int k = 0; k < CELLS / 8; k++)
      for (int p = 0; p < PORTS; p++) void'(send(p, 0, k % 2, pick_range(129, 1024)));
      wait_sent();
      clocks(100);
      for (int p = 0; p < PORTS; p++)
      if (xoff_rises[p][2] != 0 || xoff_rises[p][5] != 0)
        fail($sformatf("idle pairs: ingress alpha code %0d paused an idle pair of port %0d", code,
                       p));
      pause_level[0][0] = 1'b0;
      pause_level[0][1] = 1'b0;
      wait_delivered();
    end
    $display("idle pairs: every ingress alpha code with the buffer full of lossy packets, no xoff");
  endtask

  // Every drop reason at its edges
  static task automatic test_tm_error_edges();
    int pool;
    int id;
    int lengths[6] = '{2, 32, 33, 128, 129, 9216};
    start();
    occupancy_clear();
    for (int p = 0; p < PORTS; p++) junk_fields[p] = 1'b1;

    // First-beat checks
    send_exact(0, 1, 0, 0, pool, 1);
    send_exact(0, 1, 0, LARGEST_BYTES, pool);
    send_exact(0, 1, 0, LARGEST_BYTES + 1, pool, LARGEST_BYTES + 1);
    send_exact(1, 4, 0, 64, pool);
    send_exact(1, 15, 7, 64, pool);
    send_exact(1, 2, 8, 64, pool);
    send_exact(1, 2, 15, 64, pool);
    send_exact(1, 7, 9, 0, pool, 1);
    send_exact(2, 5, 1, LARGEST_BYTES + 1, pool, 64);
    reg_write(REG_MTU, 1500);
    mtu = 1500;
    send_exact(2, 3, 1, 1500, pool);
    send_exact(2, 3, 1, 1501, pool);
    reg_write(REG_MTU, 1);
    mtu = 1;
    send_exact(2, 3, 1, 1, pool);
    send_exact(2, 3, 1, 2, pool);
    reg_write(REG_MTU, LARGEST_BYTES);
    mtu = LARGEST_BYTES;

    // Last-beat checks: one byte short and long, and the error bit
    foreach (lengths[k]) begin
      send_exact(3, k % PORTS, 2, lengths[k], pool, lengths[k] - 1);
      send_exact(3, k % PORTS, 2, lengths[k] - 1, pool, lengths[k]);
      send_exact(3, k % PORTS, 2, lengths[k], pool, lengths[k], 1'b1);
      send_exact(3, k % PORTS, 2, lengths[k], pool);
    end
    send_exact(0, 2, 3, 1, pool, 1, 1'b1);
    send_exact(0, 2, 3, 32, pool, 32, 1'b1);
    send_exact(0, 2, 3, 32, pool, 31, 1'b1);
    send_exact(0, 2, 3, 32, pool, 33, 1'b1);
    send_exact(0, 2, 3, 100, pool, LARGEST_BYTES);
    send_exact(0, 2, 3, 1, pool);

    // Admission drop at the threshold of a paused queue
    wait_delivered();
    clocks(100);
    release_delivered();
    pause_level[1][6] = 1'b1;
    for (int k = 0; k < 2 * CELLS; k++) begin
      send_exact(2, 1, 6, CELL_BYTES, pool);
      if (pool == POOL_DROP) break;
    end
    check_queue_exact(queue_of(1, 6), "error edges, threshold");
    send_exact(2, 1, 6, CELL_BYTES, pool, CELL_BYTES, 1'b1);
    pause_level[1][6] = 1'b0;
    wait_delivered();
    clocks(100);
    release_delivered();
    check_exact_fates();
  endtask
