// Bounds of the queued clock and of an idle egress port

  // A register read that gives the clock in which its address was taken
  static task automatic read_timed(input bit [15:0] address, output bit [31:0] data,
                                   output longint taken);
    bit [1:0] resp;
    longint seen;
    seen = -1;
    fork
      brl_tm_tb.u_axil.read(address, data, resp);
      begin
        do @(posedge brl_tm_tb.clk);
        while (!(brl_tm_tb.axil_arvalid && brl_tm_tb.axil_arready));
        seen = cycle;
      end
    join
    taken = seen;
    if (resp != 2'b00) fail($sformatf("register read 0x%04h answered %0d", address, resp));
  endtask

  // Timed reads of one queue's packet counter
  static longint count_read_clock[$];
  static int count_read_value[$];
  static bit reading;

  static task automatic count_reader(input int q);
    bit [31:0] data;
    longint taken;
    while (reading) begin
      read_timed(REG_QUEUE_PACKETS + 4 * q, data, taken);
      count_read_clock.push_back(taken);
      count_read_value.push_back(data);
    end
  endtask

  // Last beats of the packets that the model queues into q, in time order
  static function automatic void queued_last_beats(int q, int first_id, output longint last_in[$]);
    last_in.delete();
    foreach (packets[id])
    if (id >= first_id && queue_of(packets[id].egress, packets[id].tclass) == q &&
        packets[id].first_reason == NO_REASON && packets[id].last_reason == NO_REASON &&
        packets[id].last_in >= 0)
      last_in.push_back(packets[id].last_in);
    last_in.sort();
  endfunction

  // No read may count a packet whose last beat came after its address. With
  // bounded set, each read must also count every packet of q whose last beat
  // was taken at least QUEUED_LIMIT + COUNT_AGE clocks before its address.
  // base is the count before the first packet of the phase.
  static function automatic void check_count_reads(int q, int first_id, int base, bit bounded,
                                                   string where);
    longint last_in[$];
    int older;
    int earlier;
    int checked;
    queued_last_beats(q, first_id, last_in);
    older = 0;
    earlier = 0;
    checked = 0;
    foreach (count_read_clock[k]) begin
      while (older < last_in.size() &&
             last_in[older] + QUEUED_LIMIT + COUNT_AGE <= count_read_clock[k])
        older++;
      while (earlier < last_in.size() && last_in[earlier] < count_read_clock[k]) earlier++;
      if ((bounded && count_read_value[k] < base + older) || count_read_value[k] > base + earlier)
        fail($sformatf(
             "%s: QUEUE_PACKETS[%0d] read %0d with its address taken at %0d, the model allows %0d to %0d",
             where, q, count_read_value[k], count_read_clock[k], bounded ? base + older : base,
             base + earlier));
      checked++;
    end
    $display("%s: %0d timed reads of QUEUE_PACKETS[%0d] over %0d packets", where, checked, q,
             last_in.size());
  endfunction

  // Clocks from each packet's last beat to the first read that counted it
  static function automatic int first_count_worst(int q, int first_id, int base);
    longint last_in[$];
    int worst;
    int read_index;
    queued_last_beats(q, first_id, last_in);
    worst = 0;
    read_index = 0;
    foreach (last_in[n]) begin
      while (read_index < count_read_clock.size() && count_read_value[read_index] < base + n + 1)
        read_index++;
      if (read_index == count_read_clock.size()) break;
      if (count_read_clock[read_index] - last_in[n] > worst)
        worst = count_read_clock[read_index] - last_in[n];
    end
    return worst;
  endfunction

  // Traffic of the queued bound
  // Long packets followed by one-beat packets keep up to 64 beats in the
  // ingress FIFO, while one-beat packets on every port keep the admission
  // requests of all four ports busy. The probes go to queue 7 of egress 0.
  static function automatic void bounds_packet(int port);
    int egress;
    egress = (port + 1) % PORTS;
    case ($urandom_range(9))
      0, 1, 2: void'(send(port, egress, pick_range(0, 6), pick_range(1, 32)));
      3: void'(send(port, 0, 7, pick_range(1, 96)));
      4, 5, 6: void'(send(port, egress, pick_range(0, 6), pick_range(33, 2048)));
      default: begin
        void'(send(port, egress, pick_range(0, 6), pick_range(1921, 1952)));
        void'(send(port, egress, pick_range(0, 6), 32));
        void'(send(port, egress, pick_range(0, 6), 32));
        void'(send(port, 0, 7, pick_range(1, 32)));
      end
    endcase
  endfunction

  static task automatic bounds_feeder(input int port);
    while (feeding) begin
      while (feeding && port_waiting(port) < 16) bounds_packet(port);
      clocks(4);
    end
  endtask

  // Failed packets ahead of a probe on ingress 1
  static task automatic failed_feeder();
    while (feeding) begin
      case ($urandom_range(3))
        0: void'(send(1, 2, 5, LARGEST_BYTES, LARGEST_BYTES, 1'b1));
        1: void'(send(1, 2, 5, LARGEST_BYTES, LARGEST_BYTES - 1));
        2: repeat (3) void'(send(1, 2, 5, 32, 31));
        default: begin
          void'(send(1, 2, 5, 4000, 4000, 1'b1));
          void'(send(1, 2, 5, 4000, 4001));
        end
      endcase
      void'(send(1, 2, 7, pick_range(1, 32)));
      while (feeding && port_waiting(1) != 0) clocks(1);
      clocks(pick_range(0, 200));
    end
  endtask

  // Idle egress check
  // For every start on a port, each DWRR packet that was still waiting
  // gives a bound: ceil(largest / Q) + START_LIMIT clocks after the later of
  // the previous packet's last beat and the clock by which it was surely
  // queued. The start must meet the smallest of these bounds.
  static function automatic void check_idle_starts(int egress, int first_id);
    int order[$];
    longint worst_gap;
    longint worst_margin;
    longint since;
    longint bound;
    longint best;
    longint best_since;
    int tclass;
    foreach (packets[id])
    if (id >= first_id && packets[id].egress == egress && packets[id].state == ST_DELIVERED)
      order.push_back(id);
    order.sort(x) with (packets[x].first_out);
    worst_gap = 0;
    worst_margin = -1;
    foreach (order[k]) begin
      best = -1;
      best_since = -1;
      for (int w = k; w < order.size(); w++) begin
        tclass = packets[order[w]].tclass;
        if (class_cfg[tclass].strict || quantum[egress][tclass] == 0) continue;
        since = packets[order[w]].last_in + QUEUED_LIMIT;
        if (k > 0 && packets[order[k-1]].last_out > since) since = packets[order[k-1]].last_out;
        bound = since + (LARGEST_BYTES + quantum[egress][tclass] - 1) / quantum[egress][tclass] +
            START_LIMIT;
        if (best < 0 || bound < best) begin
          best = bound;
          best_since = since;
        end
      end
      if (best < 0) continue;
      if (packets[order[k]].first_out - best_since > worst_gap)
        worst_gap = packets[order[k]].first_out - best_since;
      if (best - packets[order[k]].first_out < worst_margin || worst_margin < 0)
        worst_margin = best - packets[order[k]].first_out;
      if (packets[order[k]].first_out > best)
        fail($sformatf("idle egress %0d: packet %0d started at %0d, after the bound %0d", egress,
                       order[k], packets[order[k]].first_out, best));
    end
    figure($sformatf("idle egress %0d, worst clocks to a start", egress), worst_gap, "none");
    figure($sformatf("idle egress %0d, smallest margin to the bound", egress), worst_margin,
           ">= 0");
  endfunction

  static task automatic wait_started(input int id);
    longint waited;
    waited = 0;
    while (packets[id].first_out < 0 && waited < 40_000) begin
      clocks(1);
      waited++;
    end
    if (packets[id].first_out < 0) fail($sformatf("bounds: packet %0d did not start", id));
  endtask

  static task automatic wait_delivered_id(input int id);
    longint waited;
    waited = 0;
    while (packets[id].state != ST_DELIVERED && waited < 40_000) begin
      clocks(1);
      waited++;
    end
    if (packets[id].state != ST_DELIVERED) fail($sformatf("bounds: packet %0d was not delivered", id));
  endtask

  static task automatic set_quantum(input int egress, input int tclass, input int value);
    quantum[egress][tclass] = value;
    reg_write(REG_QUANTUM + 4 * queue_of(egress, tclass), value);
  endtask

  static task automatic test_tm_bounds();
    int q;
    int base;
    int first_id;
    int slow_id;
    bit [31:0] data;
    start();
    allow_refusals(1'b0);

    // Queued bound under busy admission
    q = queue_of(0, 7);
    gap_percent[3] = 15;
    first_id = packets.size();
    reg_read(REG_QUEUE_PACKETS + 4 * q, data);
    base = data;
    count_read_clock.delete();
    count_read_value.delete();
    feeding = 1'b1;
    reading = 1'b1;
    for (int p = 0; p < PORTS; p++) begin
      automatic int port = p;
      fork
        bounds_feeder(port);
      join_none
    end
    fork
      count_reader(q);
    join_none
    clocks(LARGE_BUILD ? 30_000 : 20_000);
    feeding = 1'b0;
    wait_sent();
    clocks(QUEUED_LIMIT + COUNT_AGE + 40);
    reading = 1'b0;
    clocks(40);
    check_count_reads(q, first_id, base, 1'b1, "queued bound");
    figure("clocks from a last beat to the first read counting it, busy admission",
           first_count_worst(q, first_id, base), "none");
    wait_delivered();

    // Packets behind failed ones on the same port
    // The specification gives no bound here, so only the upper count is
    // checked and the clocks to the first count are reported.
    q = queue_of(2, 7);
    gap_percent[3] = 0;
    first_id = packets.size();
    reg_read(REG_QUEUE_PACKETS + 4 * q, data);
    base = data;
    count_read_clock.delete();
    count_read_value.delete();
    feeding = 1'b1;
    reading = 1'b1;
    fork
      failed_feeder();
      count_reader(q);
    join_none
    clocks(LARGE_BUILD ? 20_000 : 12_000);
    feeding = 1'b0;
    wait_sent();
    clocks(2000);
    reading = 1'b0;
    clocks(40);
    check_count_reads(q, first_id, base, 1'b0, "behind failed packets");
    figure("clocks from a last beat to the first read counting it, behind failed packets",
           first_count_worst(q, first_id, base), "none");
    wait_delivered();

    // Idle egress bound
    // Egress 2: quantum 1, and a packet queued just after a largest packet of
    // its class. Egress 3: quantum 64, and the waiting packet queued while a
    // largest packet of another class is in progress. Each class first sends
    // two largest packets, so that the second is picked at a deficit near 1
    // and leaves it near -9,215. Egress 0 and 1: four DWRR classes below
    // zero, and a strict class on egress 0. All four ports run at once, so
    // their reads meet.
    set_quantum(2, 0, 1);
    set_quantum(3, 0, 64);
    for (int e = 0; e < 2; e++)
    for (int c = 2; c < 6; c++) set_quantum(e, c, 50 * c);
    class_cfg[6].strict = 1'b1;
    reg_write(class_reg(REG_CLASS_MODE, 6), mode_word(6));
    first_id = packets.size();

    repeat (2) void'(send(0, 2, 0, LARGEST_BYTES));
    repeat (2) void'(send(2, 3, 0, LARGEST_BYTES));
    for (int e = 0; e < 2; e++)
    for (int c = 2; c < 6; c++) begin
      void'(send(c % PORTS, e, c, LARGEST_BYTES));
      void'(send((c + 1) % PORTS, e, c, pick_range(1, 300)));
      void'(send((c + 2) % PORTS, e, c, pick_range(1, 300)));
    end
    repeat (4) void'(send(3, 0, 6, pick_range(64, 1500)));
    wait_started(first_id + 3);
    slow_id = send(3, 3, 1, LARGEST_BYTES);
    wait_started(slow_id);
    void'(send(2, 3, 0, 64));
    wait_delivered_id(first_id + 1);
    void'(send(1, 2, 0, 64));
    wait_sent();
    wait_delivered(40_000);

    for (int e = 0; e < PORTS; e++) check_idle_starts(e, first_id);
  endtask
