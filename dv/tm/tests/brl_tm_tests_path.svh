// Packet path tests: sizes, rates, latency, queues, scheduling, pause,
// errored packets and reset under traffic

  static function automatic void allow_refusals(bit allowed);
    for (int q = 0; q < QUEUES; q++) refuse_allowed[q] = allowed;
  endfunction

  static function automatic void permutation(output int map[PORTS]);
    int swap;
    int other;
    for (int p = 0; p < PORTS; p++) map[p] = p;
    for (int p = PORTS - 1; p > 0; p--) begin
      other = $urandom_range(p);
      swap = map[p];
      map[p] = map[other];
      map[other] = swap;
    end
  endfunction

  // Feeders
  // A feeder keeps its sender's list topped up with packets from the
  // test's generator until feeding falls.
  static bit feeding;
  static int traffic_kind;
  static int target_port[PORTS];

  static function automatic void next_packet(int port);
    int length;
    int egress;
    int tclass;
    case (traffic_kind)
      // permutation, 129 B to 9,216 B, half of them short
      0: begin
        length = ($urandom_range(1)) ? pick_range(129, 1024) : pick_range(129, 9216);
        void'(send(port, target_port[port], pick_range(0, 7), length));
      end
      // 64 B to any port
      1: void'(send(port, pick_range(0, 3), pick_range(0, 7), 64));
      // strict priority mix into egress 0
      2: void'(send(port, 0, pick_range(0, 7), pick_range(64, 1500)));
      // DWRR classes 0 to 3 into egress 1
      3: void'(send(port, 1, pick_range(0, 3), pick_range(64, 256)));
      // errored largest packets, with a clean packet after every fourth
      4: begin
        if ($urandom_range(4) == 0)
          void'(send(port, (port + 1) % PORTS, 1, pick_range(64, 1500)));
        else void'(send(port, port, 5, LARGEST_BYTES, LARGEST_BYTES, 1'b1));
      end
      // random mix with the odd bad packet
      default: begin
        egress = pick_range(0, 3);
        tclass = pick_range(0, 7);
        case ($urandom_range(19))
          0: length = pick_range(1, 64);
          1, 2, 3: length = pick_range(1500, 9216);
          default: length = pick_range(64, 1500);
        endcase
        case ($urandom_range(49))
          0: void'(send(port, egress, tclass, length, length, 1'b1));
          1: void'(send(port, egress, tclass, length, (length > 1) ? length - 1 : 2));
          2: void'(send(port, egress, tclass, length, length + 1));
          3: void'(send(port, pick_range(4, 15), tclass, length));
          default: void'(send(port, egress, tclass, length));
        endcase
      end
    endcase
  endfunction

  static task automatic feeder(input int port);
    while (feeding) begin
      while (feeding && port_waiting(port) < 16) next_packet(port);
      clocks(8);
    end
  endtask

  static task automatic start_feeders(input int kind, input bit [PORTS-1:0] ports);
    traffic_kind = kind;
    feeding = 1'b1;
    for (int p = 0; p < PORTS; p++) begin
      automatic int port = p;
      if (ports[p])
        fork
          feeder(port);
        join_none
    end
  endtask

  // Sizes on every port pair
  static task automatic test_tm_sizes();
    int sizes[7] = '{1, 32, 33, 128, 129, 256, 9216};
    start();
    allow_refusals(1'b0);
    for (int round = 0; round < 2; round++) begin
      if (round == 1) begin
        for (int p = 0; p < PORTS; p++) begin
          gap_percent[p] = 30;
          ready_percent[p] = 70;
          junk_fields[p] = 1'b1;
        end
      end
      for (int i = 0; i < PORTS; i++)
      for (int e = 0; e < PORTS; e++)
      foreach (sizes[s]) void'(send(i, e, (i + e + s) % CLASSES, sizes[s]));
      wait_sent();
      wait_delivered();
    end
    $display("sizes: %0d packets of 1 to 9,216 bytes over every port pair", delivered_count);
  endtask

  // Permutation at line rate
  static task automatic test_tm_line_rate();
    int map[PORTS];
    longint beats_start[PORTS];
    longint in_start[PORTS];
    longint start_cycle;
    longint span;
    int longest;
    start();
    allow_refusals(1'b0);
    permutation(map);
    for (int p = 0; p < PORTS; p++) target_port[p] = map[p];
    $display("permutation: ingress 0 to 3 into egress %0d %0d %0d %0d", map[0], map[1], map[2],
             map[3]);
    start_feeders(0, 4'hF);
    for (int waited = 0; waited < 20_000; waited += 16) begin
      if (out_first_cycle[0] >= 0 && out_first_cycle[1] >= 0 && out_first_cycle[2] >= 0 &&
          out_first_cycle[3] >= 0)
        break;
      clocks(16);
    end
    clocks(2000);
    start_cycle = cycle;
    for (int p = 0; p < PORTS; p++) begin
      beats_start[p] = out_beats[p];
      in_start[p] = in_beats[p];
    end
    clocks(LARGE_BUILD ? 120_000 : 60_000);
    span = cycle - start_cycle;
    for (int p = 0; p < PORTS; p++) begin
      check_at_least($sformatf("egress %0d beats per clock, permutation", p),
                     real'(out_beats[p] - beats_start[p]) / real'(span), 0.99);
      figure($sformatf("ingress %0d beats per clock, permutation", p),
             real'(in_beats[p] - in_start[p]) / real'(span), "none");
    end
    feeding = 1'b0;
  endtask

  // 64 B packets on every port
  static task automatic test_tm_small_packets();
    longint first_start[PORTS];
    longint out_start[PORTS];
    longint start_cycle;
    longint span;
    longint admitted;
    longint forwarded;
    real share[PORTS];
    real low;
    real high;
    start();
    allow_refusals(1'b0);
    start_feeders(1, 4'hF);
    clocks(2000);
    start_cycle = cycle;
    for (int p = 0; p < PORTS; p++) begin
      first_start[p] = in_first_beats[p];
      out_start[p] = out_packets[p];
    end
    clocks(LARGE_BUILD ? 40_000 : 20_000);
    span = cycle - start_cycle;
    admitted = 0;
    forwarded = 0;
    low = 1.0e9;
    high = 0.0;
    for (int p = 0; p < PORTS; p++) begin
      admitted += in_first_beats[p] - first_start[p];
      forwarded += out_packets[p] - out_start[p];
      share[p] = real'(in_first_beats[p] - first_start[p]) / real'(span);
      figure($sformatf("ingress %0d packets per clock, 64 B", p), share[p], "none");
      if (share[p] < low) low = share[p];
      if (share[p] > high) high = share[p];
    end
    feeding = 1'b0;
    check_at_least("packets taken per clock, 64 B on every port", real'(admitted) / real'(span),
                   0.99);
    check_at_least("packets forwarded per clock, 64 B on every port",
                   real'(forwarded) / real'(span), 0.99);
    check_at_most("ingress share spread, highest over lowest less one", high / low - 1.0, 0.05);
  endtask

  // Idle latency
  static task automatic test_tm_latency();
    int sizes[9] = '{1, 32, 33, 64, 128, 129, 256, 1500, 9216};
    int id;
    int worst;
    int latency;
    longint start_wait;
    start();
    allow_refusals(1'b0);
    worst = 0;
    for (int i = 0; i < PORTS; i++)
    for (int e = 0; e < PORTS; e++)
    foreach (sizes[s]) begin
      id = send(i, e, (3 * i + e + s) % CLASSES, sizes[s]);
      start_wait = cycle;
      while (packets[id].state != ST_DELIVERED && cycle - start_wait < 2000) clocks(1);
      if (packets[id].state != ST_DELIVERED) begin
        fail($sformatf("latency: packet %0d of %0d bytes from %0d to %0d not delivered in 2,000 clocks",
                       id, sizes[s], i, e));
        continue;
      end
      latency = packets[id].first_out - packets[id].last_in;
      if (latency > worst) worst = latency;
      if (latency > LATENCY_LIMIT)
        fail($sformatf("latency: %0d clocks for %0d bytes from ingress %0d to egress %0d", latency,
                       sizes[s], i, e));
      clocks(64);
    end
    check_at_most("idle latency, clocks", worst, LATENCY_LIMIT);
  endtask

  // One queue drained in consecutive clocks, and one-packet queues
  static task automatic test_tm_queue_drain();
    int ids[$];
    int count;
    longint span;
    longint start_wait;
    count = LARGE_BUILD ? 1000 : 400;
    class_cfg[2].egress_alpha = 9;
    start();
    allow_refusals(1'b0);

    // Queue 2 of egress 0 filled under pause, then released
    pause_level[0][2] = 1'b1;
    repeat (count) ids.push_back(send(1, 0, 2, 32));
    wait_sent();
    clocks(200);
    if (out_packets[0] != 0) fail("queue drain: packets left egress 0 under pause");
    pause_level[0][2] = 1'b0;
    start_wait = cycle;
    while (packets[ids[$]].state != ST_DELIVERED && cycle - start_wait < 20 * count) clocks(8);
    if (packets[ids[$]].state == ST_DELIVERED) begin
      span = packets[ids[$]].first_out - packets[ids[0]].first_out + 1;
      check_at_least("one queue drained, 32 B packets per clock", real'(count) / real'(span), 0.99);
    end else fail("queue drain: the queue did not drain");

    // One packet at a time into idle queues, at every spacing of 0 to 47 clocks
    for (int gap = 0; gap < 48; gap++) begin
      for (int p = 0; p < PORTS; p++) begin
        void'(send(p, (p + 1) % PORTS, 4, 32));
        void'(send(p, (p + 1) % PORTS, 4, pick_range(1, 96)));
      end
      gap_percent[0] = 0;
      wait_sent();
      clocks(gap);
    end

    // Back to back into one queue that the egress keeps empty
    repeat (300) void'(send(0, 2, 6, 32));
    wait_sent();
    wait_delivered();
  endtask

  // Strict priority over DWRR, and higher strict classes first
  static task automatic test_tm_strict();
    int order[CLASSES][$];
    int head[CLASSES];
    int id;
    int tclass;
    longint start_time;
    int checked;
    int margin;
    class_cfg[7].strict = 1'b1;
    class_cfg[6].strict = 1'b1;
    start();
    for (int c = 0; c < CLASSES; c++) refuse_allowed[queue_of(0, c)] = 1'b1;
    start_feeders(2, 4'b1110);
    clocks(LARGE_BUILD ? 60_000 : 30_000);
    feeding = 1'b0;
    wait_sent();
    wait_delivered();

    // Each start on egress 0 against the oldest waiting packet of every class above it
    margin = 128;
    foreach (packets[k])
    if (packets[k].state == ST_DELIVERED && packets[k].egress == 0)
      order[packets[k].tclass].push_back(k);
    for (int c = 0; c < CLASSES; c++) begin
      order[c].sort(x) with (packets[x].first_out);
      head[c] = 0;
    end
    checked = 0;
    for (int c = 0; c < CLASSES; c++) begin
      for (int c2 = 0; c2 < CLASSES; c2++) head[c2] = 0;
      foreach (order[c][k]) begin
        id = order[c][k];
        start_time = packets[id].first_out;
        for (int above = 0; above < CLASSES; above++) begin
          if (!class_cfg[above].strict || (class_cfg[c].strict && above <= c)) continue;
          while (head[above] < order[above].size() &&
                 packets[order[above][head[above]]].first_out <= start_time)
            head[above]++;
          if (head[above] < order[above].size() &&
              packets[order[above][head[above]]].last_in < start_time - margin)
            fail($sformatf(
                 "strict: class %0d started at %0d while class %0d had waited since %0d",
                 c, start_time, above, packets[order[above][head[above]]].last_in));
          checked++;
        end
      end
    end
    $display("strict: %0d starts checked against the strict classes above them", checked);
    for (int c = 0; c < CLASSES; c++)
      $display("strict: class %0d sent %0d packets, %0d bytes", c,
               delivered_class_packets[0][c], delivered_class_bytes[0][c]);
  endtask

  // DWRR shares
  static task automatic test_tm_dwrr();
    int quanta[4] = '{2000, 3000, 4000, 5000};
    longint bytes_start[4];
    longint packets_start[4];
    longint least;
    longint total;
    real expected;
    real seen;
    for (int c = 0; c < 4; c++) quantum[1][c] = quanta[c];
    start();
    for (int c = 0; c < 4; c++) refuse_allowed[queue_of(1, c)] = 1'b1;
    start_feeders(3, 4'b1101);
    clocks(5000);
    for (int c = 0; c < 4; c++) begin
      bytes_start[c] = delivered_class_bytes[1][c];
      packets_start[c] = delivered_class_packets[1][c];
    end
    do begin
      clocks(1000);
      least = delivered_class_packets[1][0] - packets_start[0];
      for (int c = 1; c < 4; c++)
      if (delivered_class_packets[1][c] - packets_start[c] < least)
        least = delivered_class_packets[1][c] - packets_start[c];
    end while (least < 10_000);
    total = 0;
    for (int c = 0; c < 4; c++) begin
      bytes_start[c] = delivered_class_bytes[1][c] - bytes_start[c];
      total += bytes_start[c];
    end
    feeding = 1'b0;
    for (int c = 0; c < 4; c++) begin
      expected = real'(quanta[c]) / 14000.0;
      seen = real'(bytes_start[c]) / real'(total);
      $display("dwrr: class %0d %0d packets, byte share %.4f, quantum share %.4f", c,
               delivered_class_packets[1][c] - packets_start[c], seen, expected);
      check_at_most($sformatf("dwrr class %0d share error, relative", c),
                    (seen > expected ? seen - expected : expected - seen) / expected, 0.02);
    end
  endtask

  // Pause raised at every beat offset
  static task automatic pause_offsets(input int length, input int port, input int tclass);
    int beats;
    int flow;
    longint starts;
    longint waited;
    int resume_worst;
    int depth;
    longint paused_at;
    beats = beats_of(length);
    flow = queue_of(port, tclass);

    // Enough packets that some are still waiting once the pause has taken
    // hold: those started in the 32 clocks of the bound, the one picked
    // ahead, and more.
    depth = 4 + (PAUSE_LIMIT + 16) / beats;
    resume_worst = 0;
    pause_level[port][tclass] = 1'b1;
    for (int offset = 0; offset < beats + 24; offset++) begin
      // Packets waiting in the paused queue, all of this length
      while (flow_list[flow].size() + send_queue[0][tclass].size() < depth)
        void'(send(0, port, tclass, length));
      waited = 0;
      while (flow_list[flow].size() < depth && waited < 20_000) begin
        clocks(4);
        waited += 4;
      end
      clocks(40);

      // Released, then paused again offset clocks after the first beat
      starts = out_starts[port];
      pause_level[port][tclass] = 1'b0;
      waited = 0;
      while (out_starts[port] == starts && waited < 1000) begin
        clocks(1);
        waited++;
      end
      if (out_starts[port] == starts) begin
        fail($sformatf("pause: class %0d of egress %0d not served within 1,000 clocks of the fall",
                       tclass, port));
        return;
      end
      if (waited > resume_worst) resume_worst = waited;
      clocks(offset);
      pause_level[port][tclass] = 1'b1;
      paused_at = cycle;
      starts = out_starts[port];
      clocks(2 * beats + 80);
      if (flow_list[flow].size() == 0)
        fail($sformatf(
             "pause: every packet of class %0d on egress %0d left under pause (offset %0d, %0d started after the pause, the last %0d clocks after it)",
             tclass, port, offset, out_starts[port] - starts, out_start_cycle[port] - paused_at));
    end
    pause_level[port][tclass] = 1'b0;
    figure($sformatf("pause resume clocks, %0d B", length), resume_worst, "none");
  endtask

  static task automatic test_tm_pause();
    start();
    allow_refusals(1'b0);
    pause_offsets(9216, 2, 3);
    pause_offsets(129, 2, 3);
    pause_offsets(32, 2, 3);
    pause_offsets(64, 1, 7);
    wait_sent();
    wait_delivered();
    for (int p = 0; p < PORTS; p++)
    if (pause_start_worst[p] >= 0)
      check_at_most($sformatf("egress %0d clocks from pause to the last start", p),
                    pause_start_worst[p], PAUSE_LIMIT);
  endtask

  // Restart after a pause
  // A release must start a waiting packet within the idle egress bound,
  // counted from the latest of the pause fall, the last beat before the start
  // and the clock by which the oldest waiting packet was surely queued. Each
  // release follows a pause raised again at some offset from the previous
  // start. The largest packets go first, and those still queued when the
  // short packets begin give releases that find a long packet in progress.
  localparam int RESTART_DEPTH = 12;

  // Last beat of the packet on the port that started before the given clock
  static function automatic longint last_beat_before(int port, longint start);
    longint latest;
    latest = -1;
    foreach (packets[id])
    if (packets[id].egress == port && packets[id].state == ST_DELIVERED &&
        packets[id].first_out < start && packets[id].last_out > latest)
      latest = packets[id].last_out;
    return latest;
  endfunction

  static task automatic pause_restarts(input int length, input int port, input int tclass);
    int beats;
    int flow;
    int limit;
    int oldest;
    int worst;
    int worst_fall;
    longint starts;
    longint waited;
    longint since;
    longint previous_end;
    beats = beats_of(length);
    flow = queue_of(port, tclass);
    limit = (LARGEST_BYTES + quantum[port][tclass] - 1) / quantum[port][tclass] + START_LIMIT;
    worst = -1;
    worst_fall = -1;
    pause_level[port][tclass] = 1'b1;
    for (int offset = 0; offset < beats + 8; offset++) begin
      // Packets waiting under pause
      while (flow_list[flow].size() + send_queue[0][tclass].size() < RESTART_DEPTH)
        void'(send(0, port, tclass, length));
      waited = 0;
      while (flow_list[flow].size() < RESTART_DEPTH && waited < 20_000) begin
        clocks(4);
        waited += 4;
      end
      clocks(40);

      // Release
      oldest = flow_list[flow][0];
      starts = out_starts[port];
      pause_level[port][tclass] = 1'b0;
      waited = 0;
      while (out_starts[port] == starts && waited < 1000) begin
        clocks(1);
        waited++;
      end
      if (out_starts[port] == starts) begin
        fail($sformatf("restart: class %0d of egress %0d not served within 1,000 clocks of the fall",
                       tclass, port));
        return;
      end

      // Bound of the start
      since = pause_fall_cycle[port][tclass];
      previous_end = last_beat_before(port, out_start_cycle[port]);
      if (previous_end > since) since = previous_end;
      if (packets[oldest].last_in + QUEUED_LIMIT > since)
        since = packets[oldest].last_in + QUEUED_LIMIT;
      if (out_start_cycle[port] - since > worst) worst = out_start_cycle[port] - since;
      if (out_start_cycle[port] - pause_fall_cycle[port][tclass] > worst_fall)
        worst_fall = out_start_cycle[port] - pause_fall_cycle[port][tclass];
      if (out_start_cycle[port] - since > limit)
        fail($sformatf(
             "restart: %0d B on class %0d of egress %0d started %0d clocks after the pause fell and %0d after the bound's first clock, above %0d",
             length, tclass, port, out_start_cycle[port] - pause_fall_cycle[port][tclass],
             out_start_cycle[port] - since, limit));

      // Paused again offset clocks after the first beat
      clocks(offset);
      pause_level[port][tclass] = 1'b1;
      clocks(2 * beats + 80);
    end
    pause_level[port][tclass] = 1'b0;
    figure($sformatf("restart clocks from a pause fall, %0d B on egress %0d", length, port),
           worst_fall, "none");
    check_at_most($sformatf("restart clocks from the bound's first clock, %0d B on egress %0d",
                            length, port), worst, limit);
  endtask

  static task automatic test_tm_pause_restart();
    start();
    allow_refusals(1'b0);
    pause_restarts(9216, 2, 3);
    pause_restarts(129, 2, 3);
    pause_restarts(64, 2, 3);
    pause_restarts(129, 1, 0);
  endtask

  // Egress idle watch
  // A port is idle in a clock with out_tready high and out_tvalid low. It may
  // stay idle for at most IDLE_LIMIT clocks in a row while it owes a packet,
  // meaning that a class of the port has had its pause low, and the oldest
  // packet of one of its flows has been in the block, for longer than the
  // idle latency limit. The four ports share one dequeue per clock, so a port
  // can lose a few clocks to the others, and 16 leaves room for that.
  localparam int IDLE_LIMIT = 16;

  static bit idle_watching;
  static string idle_phase;
  static int idle_run[PORTS];
  static int idle_worst[PORTS];
  static longint pause_seen[PORTS][CLASSES];

  static function automatic bit port_owes(int port);
    int flow;
    for (int c = 0; c < CLASSES; c++) begin
      if (cycle - pause_seen[port][c] <= LATENCY_LIMIT) continue;
      if (!class_cfg[c].strict && quantum[port][c] == 0) continue;
      for (int i = 0; i < PORTS; i++) begin
        flow = QUEUES * i + queue_of(port, c);
        if (flow_list[flow].size() != 0 &&
            cycle - packets[flow_list[flow][0]].last_in > LATENCY_LIMIT)
          return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  static task automatic idle_watch();
    for (int p = 0; p < PORTS; p++) begin
      idle_run[p] = 0;
      idle_worst[p] = 0;
      for (int c = 0; c < CLASSES; c++) pause_seen[p][c] = cycle;
    end
    while (idle_watching) begin
      @(negedge brl_tm_tb.clk);
      for (int p = 0; p < PORTS; p++) begin
        for (int c = 0; c < CLASSES; c++) if (brl_tm_tb.pause[p][c]) pause_seen[p][c] = cycle;
        if (brl_tm_tb.out_tready[p] && !brl_tm_tb.out_tvalid[p] && port_owes(p)) begin
          idle_run[p]++;
          if (idle_run[p] > idle_worst[p]) idle_worst[p] = idle_run[p];
          if (idle_run[p] == IDLE_LIMIT + 1)
            fail($sformatf("%s: egress %0d idle for %0d clocks while it owes a packet",
                           idle_phase, p, idle_run[p]));
        end else idle_run[p] = 0;
      end
    end
  endtask

  static function automatic void idle_figure(int port);
    figure($sformatf("%s: longest idle run of egress %0d while it owed a packet", idle_phase, port),
           idle_worst[port], $sformatf("<= %0d", IDLE_LIMIT));
  endfunction

  static function automatic void pause_figure(int port);
    figure($sformatf("%s: clocks from pause to the last start on egress %0d", idle_phase, port),
           pause_start_worst[port], $sformatf("<= %0d", PAUSE_LIMIT));
  endfunction

  // Starvation feed
  // Ingress ports 0 to 2 each keep a one-beat packet for one queue offered.
  static bit starve_feeding;

  static task automatic starve_feeder(input int egress, input int tclass);
    while (starve_feeding) begin
      for (int i = 0; i < 3; i++)
      while (send_queue[i][tclass].size() < 2) void'(send(i, egress, tclass, pick_range(1, 32)));
      clocks(1);
    end
  endtask

  static task automatic starve_feed(input int egress, input int tclass);
    starve_feeding = 1'b1;
    fork
      starve_feeder(egress, tclass);
    join_none
  endtask

  // 600 one-beat packets from ingress 0 to 2 held in one paused queue
  static task automatic starve_fill(input int egress, input int tclass, ref int ids[$]);
    longint starts;
    int q;
    q = queue_of(egress, tclass);
    ids.delete();
    starts = out_starts[egress];
    pause_level[egress][tclass] = 1'b1;
    clocks(2);
    for (int k = 0; k < 200; k++)
    for (int i = 0; i < 3; i++) ids.push_back(send(i, egress, tclass, pick_range(1, 32)));
    wait_sent();
    clocks(100);
    if (out_starts[egress] != starts)
      fail($sformatf("%s: egress %0d started %0d packets under pause", idle_phase, egress,
                     out_starts[egress] - starts));

    // Every packet admitted, the first MIN of them into MIN and the rest shared
    occupancy_clear();
    foreach (ids[k]) void'(admit(ids[k]));
    check_queue_exact(q, idle_phase);
    occupancy_clear();
  endtask

  // Waits for the held packets and gives the span of their starts
  static task automatic starve_wait(input int ids[$], input int limit, output longint first,
                                    output longint last);
    longint waited;
    bit done;
    waited = 0;
    do begin
      clocks(8);
      waited += 8;
      done = 1'b1;
      foreach (ids[k]) if (packets[ids[k]].state != ST_DELIVERED) done = 1'b0;
    end while (!done && waited < limit);
    first = -1;
    last  = -1;
    if (!done) begin
      fail($sformatf("%s: the %0d held packets were not all delivered in %0d clocks", idle_phase,
                     ids.size(), limit));
      return;
    end
    foreach (ids[k]) begin
      if (first < 0 || packets[ids[k]].first_out < first) first = packets[ids[k]].first_out;
      if (packets[ids[k]].first_out > last) last = packets[ids[k]].first_out;
    end
  endtask

  static task automatic starve_stop();
    starve_feeding = 1'b0;
    wait_sent();
    wait_delivered();
    if (outstanding() != 0)
      fail($sformatf("%s: %0d packets still owed after the drain", idle_phase, outstanding()));
  endtask

  // Each case starts from reset, so that one that fails leaves the next one
  // as the specification's case describes it. The counters and the occupancy
  // of the case before are checked first, because the reset clears them.
  static task automatic starve_restart(input string phase);
    check_accounted();
    check_refusals();
    if (refused_checked != 0)
      $display("model: %0d refused packets, each allowed by the occupancy bound",
               refused_checked);
    check_counters();
    check_idle();
    reset_seen();
    start();
    idle_phase = phase;
    for (int p = 0; p < PORTS; p++) idle_worst[p] = 0;
  endtask

  // Egress starved while ingress writes go on
  static task automatic test_tm_buf_write_starve();
    localparam int PORT = 3;
    localparam int TCLASS = 5;
    localparam int OTHER = 0;
    localparam int DELAY = 100;
    int ids[$];
    longint first;
    longint last;
    longint others;
    longint rises;
    bit [31:0] data;
    start();
    allow_refusals(1'b0);
    idle_watching = 1'b1;
    fork
      idle_watch();
    join_none

    // Held queue drained while the feed refills it
    idle_phase = "starve, feed into the held queue";
    starve_fill(PORT, TCLASS, ids);
    pause_level[PORT][TCLASS] = 1'b0;
    starve_feed(PORT, TCLASS);
    starve_wait(ids, 20 * ids.size(), first, last);
    if (first >= 0)
      check_at_least("starve, feed into the held queue: held packets started per clock",
                     real'(ids.size()) / real'(last - first + 1), 0.99);
    clocks(300);
    starve_stop();
    idle_figure(PORT);

    // Feed into another egress port, which shares the dequeue
    starve_restart("starve, feed into egress 0");
    starve_fill(PORT, TCLASS, ids);
    pause_level[PORT][TCLASS] = 1'b0;
    starve_feed(OTHER, TCLASS);
    starve_wait(ids, 20 * ids.size(), first, last);
    if (first >= 0) begin
      others = 0;
      foreach (packets[k])
      if (packets[k].state == ST_DELIVERED && packets[k].egress == OTHER &&
          packets[k].first_out >= first && packets[k].first_out <= last)
        others++;
      figure("starve, feed into egress 0: held packets started per clock on egress 3",
             real'(ids.size()) / real'(last - first + 1), "none");
      check_at_least("starve, feed into egress 0: packets started per clock on egresses 3 and 0",
                     real'(ids.size() + others) / real'(last - first + 1), 0.99);
    end
    clocks(300);
    starve_stop();
    idle_figure(PORT);

    // Pause raised again 40 clocks after it fell, with the feed on
    // The queue reaches its threshold under the second pause, so its
    // refusals are allowed, each against the occupancy bound.
    starve_restart("starve, pause again");
    starve_fill(PORT, TCLASS, ids);
    pause_level[PORT][TCLASS] = 1'b0;
    starve_feed(PORT, TCLASS);
    clocks(40);
    pause_level[PORT][TCLASS] = 1'b1;
    refuse_allowed[queue_of(PORT, TCLASS)] = 1'b1;
    clocks(600);
    pause_level[PORT][TCLASS] = 1'b0;
    clocks(400);
    starve_stop();
    idle_figure(PORT);
    pause_figure(PORT);

    // Lossless incast of one-beat packets, with PFC received on the egress
    // In the large build the ingress alpha of 1/64 keeps the pair threshold
    // near the small build's, so that xoff rises within the run.
    starve_restart("starve, lossless incast");
    allow_refusals(1'b0);
    class_cfg[TCLASS].reserve_cells = LARGEST_CELLS + xon_offset;
    class_cfg[TCLASS].headroom_cells = headroom_for(DELAY);
    class_cfg[TCLASS].lossless = 1'b1;
    class_cfg[TCLASS].ingress_alpha = LARGE_BUILD ? 0 : 6;
    reg_write(class_reg(REG_CLASS_RESERVE, TCLASS), class_cfg[TCLASS].reserve_cells);
    reg_write(class_reg(REG_CLASS_HEADROOM, TCLASS), class_cfg[TCLASS].headroom_cells);
    reg_write(class_reg(REG_CLASS_MODE, TCLASS), mode_word(TCLASS));
    for (int p = 0; p < PORTS; p++) begin
      xoff_mode[p] = XOFF_HONOUR;
      xoff_delay[p] = DELAY;
      pause_flip_classes[p] = (p == PORT) ? 8'(1 << TCLASS) : 8'h00;
    end
    pause_flip_per_mille = 5;
    starve_feed(PORT, TCLASS);
    clocks(16_000);
    pause_flip_per_mille = 0;
    pause_level[PORT][TCLASS] = 1'b0;
    starve_stop();
    rises = 0;
    for (int i = 0; i < 3; i++) rises += xoff_rises[i][TCLASS];
    $display("%s: xoff of class %0d rose %0d times on ingress 0 to 2", idle_phase, TCLASS, rises);
    if (rises == 0) fail({idle_phase, ": xoff never rose, so the incast did not reach PFC"});
    for (int i = 0; i < 3; i++) begin
      reg_read(REG_PAIR_LOSSLESS_DROPS + 4 * (8 * i + TCLASS), data);
      if (data != 0)
        fail($sformatf("starve, lossless incast: %0d lossless drops on pair (%0d, %0d)", data, i,
                       TCLASS));
    end
    idle_figure(PORT);
    pause_figure(PORT);
    idle_watching = 1'b0;
  endtask

  // Errored largest packets back to back beside clean traffic
  static task automatic test_tm_error_jumbo();
    start();
    allow_refusals(1'b0);
    start_feeders(4, 4'hF);
    clocks(LARGE_BUILD ? 200_000 : 60_000);
    feeding = 1'b0;
    wait_sent();
    wait_delivered();
    $display("error jumbo: %0d clean packets delivered", delivered_count);
  endtask

  // Random traffic, gaps, tready and pause, with a reset in the middle
  static task automatic test_tm_random_reset();
    int id;
    bit [31:0] data;
    bit [1:0] resp;
    longint released;
    int saved_ready[PORTS];
    start();
    allow_refusals(1'b1);
    for (int p = 0; p < PORTS; p++) begin
      gap_percent[p] = pick_range(0, 40);
      ready_percent[p] = pick_range(40, 100);
      junk_fields[p] = 1'b1;
    end
    pause_flip_per_mille = 2;
    start_feeders(5, 4'hF);
    clocks(LARGE_BUILD ? 60_000 : 30_000);

    // Reset in mid-traffic, then a register read and an offered beat in the first clock after it
    feeding = 1'b0;
    brl_tm_tb.reset_assert();
    check_refusals(1'b1);
    $display("model: %0d packets refused before the reset, each allowed by the occupancy bound",
             refused_checked);
    reset_seen();
    for (int p = 0; p < PORTS; p++)
    for (int c = 0; c < CLASSES; c++) send_queue[p][c].delete();
    allow_refusals(1'b0);
    id = send(0, 1, 2, 200);
    clocks(5);

    // Packets offered across the reset
    // The senders put back the packets that were only offered, and these and
    // our own packet enter an empty buffer under the reset configuration, so
    // every one of them must be admitted.
    for (int p = 0; p < PORTS; p++)
    for (int c = 0; c < CLASSES; c++)
    foreach (send_queue[p][c][k]) packets[send_queue[p][c][k]].may_refuse = 1'b0;
    brl_tm_tb.reset_release();
    released = cycle;
    first_clock_access(data, resp);
    wait_ready();

    // Occupancy once those packets have left
    // They are admitted as soon as in_tready rises, so the idle check waits
    // for their delivery with every pause low and every egress ready.
    pause_flip_per_mille = 0;
    for (int p = 0; p < PORTS; p++) begin
      saved_ready[p] = ready_percent[p];
      ready_percent[p] = 100;
      for (int c = 0; c < CLASSES; c++) pause_level[p][c] = 1'b0;
    end
    wait_sent();
    wait_delivered();
    if (packets[id].state != ST_DELIVERED)
      fail($sformatf("packet %0d, offered during the reset, was not delivered", id));
    check_idle();

    // Same traffic again
    for (int p = 0; p < PORTS; p++) ready_percent[p] = saved_ready[p];
    pause_flip_per_mille = 2;
    configure();
    allow_refusals(1'b1);
    start_feeders(5, 4'hF);
    clocks(LARGE_BUILD ? 60_000 : 30_000);
    feeding = 1'b0;
  endtask
