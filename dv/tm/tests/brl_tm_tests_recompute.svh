// Shared pool recompute under back-to-back refused class writes

  // A register write that gives the clock in which both its address and data
  // had been taken, and the clock of its response
  static task automatic write_timed(input bit [15:0] address, input bit [31:0] data,
                                    output bit [1:0] resp, output longint taken,
                                    output longint answered);
    longint address_clock;
    longint data_clock;
    longint response_clock;
    int waited;
    address_clock = -1;
    data_clock = -1;
    response_clock = -1;
    fork
      brl_tm_tb.u_axil.write(address, data, resp);
      begin
        waited = 0;
        do begin
          @(posedge brl_tm_tb.clk);
          if (address_clock < 0 && brl_tm_tb.axil_awvalid && brl_tm_tb.axil_awready)
            address_clock = cycle;
          if (data_clock < 0 && brl_tm_tb.axil_wvalid && brl_tm_tb.axil_wready) data_clock = cycle;
          if (brl_tm_tb.axil_bvalid && brl_tm_tb.axil_bready) response_clock = cycle;
        end while (response_clock < 0 && ++waited <= brl_tm_tb.u_axil.timeout_clocks + 16);
      end
    join
    taken = (address_clock > data_clock) ? address_clock : data_clock;
    answered = response_clock;
  endtask

  // Refused writes, back to back
  // Each write raises CLASS_MIN of a class other than the held one to a value
  // that the buffer allows but that leaves S below zero.
  static bit recompute_writing;
  static bit recompute_writer_done;
  static int recompute_writes;
  static longint recompute_worst_answer;

  static task automatic refused_writer(input int held_class, input int value);
    bit [1:0] resp;
    longint taken;
    longint answered;
    int other;
    other = held_class;
    while (recompute_writing) begin
      other = (other + 1) % CLASSES;
      if (other == held_class) other = (other + 1) % CLASSES;
      write_timed(class_reg(REG_CLASS_MIN, other), value, resp, taken, answered);
      error_expected |= ERROR_REFUSED;
      recompute_writes++;
      if (resp != 2'b10)
        fail($sformatf(
             "recompute: CLASS_MIN[%0d] <= %0d taken at %0d answered %0d at %0d, expected SLVERR",
             other, value, taken, resp, answered));
      if (answered < 0 || taken < 0)
        fail($sformatf("recompute: CLASS_MIN[%0d] <= %0d not answered (taken at %0d)", other,
                       value, taken));
      else begin
        if (answered - taken > recompute_worst_answer) recompute_worst_answer = answered - taken;
        if (answered - taken > CONFIG_APPLY_CLOCKS)
          fail($sformatf(
               "recompute: CLASS_MIN[%0d] <= %0d taken at %0d answered at %0d, %0d clocks, above %0d",
               other, value, taken, answered, answered - taken, CONFIG_APPLY_CLOCKS));
      end
    end
    recompute_writer_done = 1'b1;
  endtask

  static task automatic expect_shared_pool(input int expected, input string where,
                                           output longint taken);
    bit [31:0] data;
    read_timed(REG_SHARED_POOL, data, taken);
    if (data[15:0] != expected)
      fail($sformatf("recompute, %s: SHARED_POOL address taken at %0d reads %0d, expected %0d",
                     where, taken, data[15:0], expected));
  endtask

  // One round: 90 cells held in a MIN of 100, MIN shrunk to 8 under them,
  // then the queue drained while refused class writes run back to back. The
  // writes start offset clocks after the shrink, so that rounds meet the
  // recompute at different phases.
  static longint recompute_pause_fall;
  static bit recompute_reader_done;

  // S with the cells still held, counted only if its address came before the pause fell
  static task automatic held_reader(input int round, input int expected);
    bit [31:0] data;
    longint taken;
    clocks(20);
    read_timed(REG_SHARED_POOL, data, taken);
    if ((recompute_pause_fall < 0 || taken < recompute_pause_fall) && data[15:0] != expected)
      fail($sformatf(
           "recompute, round %0d, cells held: SHARED_POOL address taken at %0d reads %0d, expected %0d",
           round, taken, data[15:0], expected));
    recompute_reader_done = 1'b1;
  endtask

  static task automatic recompute_round(input int round, input int ingress, input int egress,
                                        input int tclass, input int offset,
                                        input int refused_value);
    int q;
    int ids[$];
    int pool;
    int held_shared;
    int final_shared;
    longint start_wait;
    longint last_out;
    longint taken;
    q = queue_of(egress, tclass);

    // 90 one-beat packets into a MIN of 100
    reg_write(class_reg(REG_CLASS_MIN, tclass), 100);
    class_cfg[tclass].min_cells = 100;
    pause_level[egress][tclass] = 1'b1;
    clocks(4);
    repeat (90) ids.push_back(send(ingress, egress, tclass, BEAT_BYTES));
    wait_sent();
    clocks(64);
    foreach (ids[k]) begin
      pool = admit(ids[k]);
      if (pool != POOL_MIN)
        fail($sformatf("recompute: the model put packet %0d of queue %0d in pool %0d, not MIN",
                       ids[k], q, pool));
    end
    check_queue_exact(q, $sformatf("recompute, round %0d, 90 cells held", round));

    // MIN shrunk under the held cells
    reg_write(class_reg(REG_CLASS_MIN, tclass), 8);
    class_cfg[tclass].min_cells = 8;
    held_shared = shared_pool();
    expect_shared_pool(held_shared, $sformatf("round %0d, MIN shrunk with 90 cells held", round),
                       taken);

    // Refused writes from here until after the last read
    clocks(offset);
    recompute_writing = 1'b1;
    recompute_writer_done = 1'b0;
    recompute_pause_fall = -1;
    recompute_reader_done = 1'b0;
    fork
      refused_writer(tclass, refused_value);
      held_reader(round, held_shared);
    join_none

    // The queue drains at one packet per clock
    clocks(60);
    recompute_pause_fall = cycle;
    pause_level[egress][tclass] = 1'b0;
    start_wait = cycle;
    while (packets[ids[$]].state != ST_DELIVERED && cycle - start_wait < 20_000) clocks(1);
    last_out = -1;
    foreach (ids[k]) begin
      if (packets[ids[k]].state != ST_DELIVERED)
        fail($sformatf("recompute: packet %0d of queue %0d was not delivered", ids[k], q));
      else if (packets[ids[k]].last_out > last_out) last_out = packets[ids[k]].last_out;
      release_cells(ids[k]);
    end
    final_shared = shared_pool();

    // Every release is at least 100 clocks old from here on
    while (cycle < last_out + 110 || !recompute_reader_done) clocks(1);
    expect_shared_pool(final_shared, $sformatf("round %0d, 110 clocks after the last egress beat",
                                             round), taken);
    $display(
        "recompute, round %0d: queue %0d from ingress %0d, writes from offset %0d, pause fell at %0d, egress beats %0d to %0d, first read taken at %0d",
        round, q, ingress, offset, recompute_pause_fall, packets[ids[0]].first_out, last_out,
        taken);
    check_queue_exact(q, $sformatf("recompute, round %0d, drained", round));
    for (int k = 0; k < 8; k++) begin
      clocks(pick_range(10, 60));
      expect_shared_pool(final_shared, $sformatf("round %0d, read %0d after the drain", round, k + 2),
                         taken);
    end

    // The refused writes changed nothing
    recompute_writing = 1'b0;
    while (!recompute_writer_done) clocks(1);
    for (int c = 0; c < CLASSES; c++)
      reg_expect(class_reg(REG_CLASS_MIN, c), '1, class_cfg[c].min_cells,
                 $sformatf("recompute, round %0d, CLASS_MIN[%0d] after the refused writes", round, c));
    expect_shared_pool(final_shared, $sformatf("round %0d, after the refused writes", round), taken);
  endtask

  static task automatic test_tm_pool_recompute();
    int refused_value;
    int kept;
    start();
    occupancy_clear();
    allow_refusals(1'b0);

    // A MIN of 125/128 of the buffer for one class leaves S below zero by
    // the formula even with every cell free, and is not above the buffer, so
    // only the S rule refuses it.
    refused_value = CELLS * 125 / 128;
    for (int c = 0; c < CLASSES; c++) begin
      kept = class_cfg[c].min_cells;
      class_cfg[c].min_cells = refused_value;
      if (configured_shared() >= 0 || refused_value > CELLS)
        fail($sformatf("recompute: a MIN of %0d for class %0d gives S %0d, so it tests no refusal",
                       refused_value, c, configured_shared()));
      class_cfg[c].min_cells = kept;
    end

    recompute_writes = 0;
    recompute_worst_answer = 0;
    for (int round = 0; round < 16; round++)
      recompute_round(round, pick_range(0, PORTS - 1), pick_range(0, PORTS - 1),
                      pick_range(0, CLASSES - 1), round, refused_value);
    $display("recompute: %0d refused writes, slowest answered %0d clocks after its address and data",
             recompute_writes, recompute_worst_answer);
  endtask
